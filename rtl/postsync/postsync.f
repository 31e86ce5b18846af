rtl/postsync/scv_cordic_pkg.sv
rtl/postsync/scv_ps_pkg.sv
rtl/postsync/scv_ps_rotator.sv
rtl/postsync/scv_ps_vector.sv
rtl/postsync/scv_ps_search.sv
rtl/postsync/scv_ps_pilots.sv
rtl/postsync/scv_ps_tables.sv
rtl/postsync/scv_ps_reader.sv
rtl/postsync/scv_ps_datapath.sv
rtl/postsync/scv_ps_phase.sv
rtl/postsync/scv_ps_centroid.sv
rtl/postsync/scv_postsync.sv
