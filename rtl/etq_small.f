-F etq_common.f
-GN_LINES=1
-GTONES_PER_LINE=4
-GN_DRIVE=4
