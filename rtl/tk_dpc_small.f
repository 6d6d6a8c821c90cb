// Small build: four channels, 16-entry fault log
-F tk_dpc.f
-GNUM_CH=4
-GLOG_DEPTH=16
