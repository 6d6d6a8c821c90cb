// Large build: eight channels, 64-entry fault log
-F tk_dpc.f
-GNUM_CH=8
-GLOG_DEPTH=64
