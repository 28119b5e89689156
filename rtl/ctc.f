+incdir+rtl
// Shared primitives
rtl/ctc_sync.v
rtl/ctc_secded_enc.v
rtl/ctc_secded_dec.v
rtl/ctc_ram_sp.v
rtl/ctc_ram_1r1w.v
// Timing
rtl/ctc_timing_fcheck.v
rtl/ctc_timing_fsel.v
rtl/ctc_timing_fcdec.v
rtl/ctc_timing_relq.v
rtl/ctc_timing_stream.v
rtl/ctc_timing.v
// Configuration
rtl/ctc_cfg_view.v
rtl/ctc_cfg_legal.v
rtl/ctc_cfg_regs.v
rtl/ctc_cfg_commit.v
rtl/ctc_cfg_tmr_copy.v
rtl/ctc_cfg_vote.v
rtl/ctc_cfg_scrub.v
rtl/ctc_cfg_automask.v
rtl/ctc_cfg_read.v
rtl/ctc_cfg_i2c.v
rtl/ctc_cfg.v
// Edge extraction
rtl/ctc_edge_ch.v
rtl/ctc_edge.v
// Deskew
rtl/ctc_deskew_calc.v
rtl/ctc_deskew_queue.v
rtl/ctc_deskew_compact.v
rtl/ctc_deskew_drop.v
rtl/ctc_deskew.v
// Coincidence
rtl/ctc_coinc_scan.v
rtl/ctc_coinc_count.v
rtl/ctc_coinc_segment.v
rtl/ctc_coinc_pick.v
rtl/ctc_coinc.v
// Level-1 buffer and matcher
rtl/ctc_l1buf.v
rtl/ctc_match.v
// Derandomizer and packer
rtl/ctc_derand_slots.v
rtl/ctc_derand_queue.v
rtl/ctc_derand_refused.v
rtl/ctc_derand_store.v
rtl/ctc_derand.v
rtl/ctc_pack.v
// Test pulses
rtl/ctc_tpgen_board.v
rtl/ctc_tpgen.v
// Drift tracking
rtl/ctc_drift.v
// Noise monitor
rtl/ctc_noise_count.v
rtl/ctc_noise_decide.v
rtl/ctc_noise.v
// Scan monitor
rtl/ctc_scanmon_engine.v
rtl/ctc_scanmon.v
// Top
rtl/ctc_top.v
