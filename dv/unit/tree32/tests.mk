UNIT_TESTS += unit/tree32:full_rate
UNIT_TESTS += unit/tree32:gaps
UNIT_TESTS += unit/tree32:equal
UNIT_TESTS += unit/tree32:index
UNIT_TESTS += unit/tree32:reset
UNIT_TESTS += unit/tree32:banks
UNIT_TESTS += unit/tree32:write_inactive
UNIT_TESTS += unit/tree32:phase_distinct
