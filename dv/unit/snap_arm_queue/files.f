+define+SNAP_CASE_ARM_QUEUE
-f dv/unit/snap/files.f
