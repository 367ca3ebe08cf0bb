UNIT_TESTS += unit/acc:directed
UNIT_TESTS += unit/acc:random
UNIT_TESTS += unit/acc:reset
UNIT_TESTS += unit/acc:banks
UNIT_TESTS += unit/acc:bank_write
