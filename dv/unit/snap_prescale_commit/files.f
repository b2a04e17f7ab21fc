+define+SNAP_CASE_PRESCALE_COMMIT
-f dv/unit/snap/files.f
