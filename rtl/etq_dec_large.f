-F etq_dec_common.f
-GD=7
-GN_SRC=7
-GN_SLOTS=16
