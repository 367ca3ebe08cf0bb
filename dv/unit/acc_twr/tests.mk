UNIT_TESTS += unit/acc_twr:directed
UNIT_TESTS += unit/acc_twr:random
UNIT_TESTS += unit/acc_twr:reset
UNIT_TESTS += unit/acc_twr:banks
UNIT_TESTS += unit/acc_twr:bank_write
