+define+SCH_PHASES=4
-f dv/tm/unit/sch/files.f
