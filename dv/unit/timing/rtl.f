+incdir+rtl
rtl/ctc_timing_fcheck.v
rtl/ctc_timing_fsel.v
rtl/ctc_timing_fcdec.v
rtl/ctc_timing_relq.v
rtl/ctc_timing_stream.v
rtl/ctc_timing.v
