-F etq_common.f
-GN_LINES=2
-GTONES_PER_LINE=8
-GN_DRIVE=16
