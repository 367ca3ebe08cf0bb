UNIT_TESTS += unit/acc:directed
UNIT_TESTS += unit/acc:random
UNIT_TESTS += unit/acc:reset
