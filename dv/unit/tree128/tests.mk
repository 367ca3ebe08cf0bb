UNIT_TESTS += unit/tree128:full_rate
