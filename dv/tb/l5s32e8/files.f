+define+TB_SELECTED_TESTS
+define+TB_NO_LANE_TESTS
-f dv/tb/files.f
