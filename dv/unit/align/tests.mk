UNIT_TESTS += unit/align:selftest
