+incdir+rtl
rtl/ctc_timing_fcdec.v
rtl/ctc_timing_relq.v
rtl/ctc_timing_stream.v
rtl/ctc_timing.v
