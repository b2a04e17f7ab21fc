+define+SNAP_CASE_PRESCALE_RANDOM
-f dv/unit/snap/files.f
