UNIT_TESTS += unit/csr:reset_values
UNIT_TESTS += unit/csr:access
UNIT_TESTS += unit/csr:unmapped
UNIT_TESTS += unit/csr:interrupts
UNIT_TESTS += unit/csr:model_data
UNIT_TESTS += unit/csr:pulses
UNIT_TESTS += unit/csr:first_cycle
UNIT_TESTS += unit/csr:reset_access
