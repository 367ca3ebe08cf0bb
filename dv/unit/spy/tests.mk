UNIT_TESTS += unit/spy:capture_short
UNIT_TESTS += unit/spy:capture_wrap
UNIT_TESTS += unit/spy:readout_wrap
UNIT_TESTS += unit/spy:stop_error
UNIT_TESTS += unit/spy:stop_command
UNIT_TESTS += unit/spy:playback
UNIT_TESTS += unit/spy:refusals
UNIT_TESTS += unit/spy:reset_readout
