+define+RX_SMALL
-f dv/flink/unit/rx/files.f
