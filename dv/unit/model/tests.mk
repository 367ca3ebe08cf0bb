UNIT_TESTS += unit/model:selftest
