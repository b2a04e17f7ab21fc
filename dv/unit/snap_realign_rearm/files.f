+define+SNAP_CASE_REALIGN_REARM
-f dv/unit/snap/files.f
