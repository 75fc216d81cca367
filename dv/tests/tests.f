+define+DHN_TOP_TESTS
+incdir+dv/checkers
+incdir+dv/tests
dv/checkers/dhn_invariants.sv
dv/tests/dhn_top_tests.sv
