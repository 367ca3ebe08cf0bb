UNIT_TESTS += unit/tree:full_rate
UNIT_TESTS += unit/tree:gaps
UNIT_TESTS += unit/tree:equal
UNIT_TESTS += unit/tree:index
UNIT_TESTS += unit/tree:reset
UNIT_TESTS += unit/tree:banks
UNIT_TESTS += unit/tree:write_inactive
UNIT_TESTS += unit/tree:phase_distinct
