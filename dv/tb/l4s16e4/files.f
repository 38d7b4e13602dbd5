+define+TB_NO_LANE_TESTS
-f dv/tb/files.f
