TOP_TESTS += top:uc1
TOP_TESTS += top:directed
TOP_TESTS += top:uc2
TOP_TESTS += top:uc3
TOP_TESTS += top:uc3_random
TOP_TESTS += top:uc5
TOP_TESTS += top:model_cause
