UNIT_TESTS += unit/tree128:full_rate
UNIT_TESTS += unit/tree128:banks
UNIT_TESTS += unit/tree128:write_inactive
UNIT_TESTS += unit/tree128:phase_distinct
