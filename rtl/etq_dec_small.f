-F etq_dec_common.f
-GD=3
-GN_SRC=5
-GN_SLOTS=4
