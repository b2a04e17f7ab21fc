+define+SNAP_CASE_FLAG_AGE
-f dv/unit/snap/files.f
