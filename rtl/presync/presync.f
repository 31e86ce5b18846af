rtl/presync/scv_presync_cordic.sv
rtl/presync/scv_presync_peak.sv
rtl/presync/scv_presync_weight.sv
rtl/presync/scv_presync.sv
