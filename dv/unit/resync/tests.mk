UNIT_TESTS += unit/resync:sw_timing
UNIT_TESTS += unit/resync:hw_sw
UNIT_TESTS += unit/resync:enable_resync
