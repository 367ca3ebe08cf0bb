UNIT_TESTS += unit/sort:all_equal
UNIT_TESTS += unit/sort:tie_pairs
UNIT_TESTS += unit/sort:tie_runs
UNIT_TESTS += unit/sort:random
UNIT_TESTS += unit/sort:random_gaps
UNIT_TESTS += unit/sort:reset_mid
UNIT_TESTS += unit/sort:random_xinit:+verilator+rand+reset+2,+verilator+seed+11
