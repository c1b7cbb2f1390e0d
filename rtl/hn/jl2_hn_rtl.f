+incdir+rtl/hn/include
rtl/hn/ram/jl2_hn_rf_1r1w.v
rtl/hn/ram/jl2_hn_sram_1p.v
rtl/hn/jl2_hn_fabric_if.v
rtl/hn/jl2_hn_req_q.v
rtl/hn/jl2_hn_pipe_decide.v
rtl/hn/jl2_hn_pipe.v
rtl/hn/jl2_hn_sf.v
rtl/hn/jl2_hn_tracker_rr.v
rtl/hn/jl2_hn_tracker_snp.v
rtl/hn/jl2_hn_tracker_entry.v
rtl/hn/jl2_hn_data_buf.v
rtl/hn/jl2_hn_mem_if.v
rtl/hn/jl2_hn_tracker.v
rtl/hn/jl2_hn_regs.v
rtl/hn/jl2_hn_top.v
