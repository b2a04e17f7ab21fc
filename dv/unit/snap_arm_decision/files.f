+define+SNAP_CASE_ARM_DECISION
-f dv/unit/snap/files.f
