+incdir+dv/sva
dv/sva/ctc_ram_sp_sva.sv
dv/sva/ctc_ram_1r1w_sva.sv
dv/sva/ctc_timing_sva.sv
dv/sva/ctc_timing_fsel_sva.sv
dv/sva/ctc_cfg_sva.sv
dv/sva/ctc_cfg_move_sva.sv
dv/sva/ctc_cfg_automask_sva.sv
dv/sva/ctc_edge_sva.sv
dv/sva/ctc_deskew_sva.sv
dv/sva/ctc_coinc_sva.sv
dv/sva/ctc_l1buf_sva.sv
dv/sva/ctc_match_sva.sv
dv/sva/ctc_match_bind.sv
dv/sva/ctc_derand_sva.sv
dv/sva/ctc_pack_sva.sv
dv/sva/ctc_r3_sva.sv
dv/sva/ctc_tpgen_sva.sv
dv/sva/ctc_scanmon_sva.sv
dv/sva/ctc_drift_sva.sv
dv/sva/ctc_intake_sva.sv
dv/sva/ctc_noise_sva.sv
