TOP_TESTS += top_twr:uc1
TOP_TESTS += top_twr:directed
TOP_TESTS += top_twr:uc2
TOP_TESTS += top_twr:uc4
TOP_TESTS += top_twr:uc3_tower
TOP_TESTS += top_twr:commit_resync
TOP_TESTS += top_twr:unmapped
TOP_TESTS += top_twr:commit_meet
