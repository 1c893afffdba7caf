dv/msm/stream/bnt_msm_stream_mem.sv
dv/msm/stream/bnt_msm_stream_tb.sv
