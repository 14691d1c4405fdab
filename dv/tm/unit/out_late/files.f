+define+OUT_TWO_LATE
-f dv/tm/unit/out/files.f
