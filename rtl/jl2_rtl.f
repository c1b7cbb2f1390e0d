+incdir+rtl/include
rtl/ram/jl2_sram_1r1w.v
rtl/jl2_amo_alu.v
rtl/jl2_core_if.v
rtl/jl2_data_ctrl.v
rtl/jl2_fabric_if.v
rtl/jl2_fabric_in.v
rtl/jl2_inv_queue.v
rtl/jl2_iq_match.v
rtl/jl2_low_pick.v
rtl/jl2_mshr.v
rtl/jl2_mshr_entry.v
rtl/jl2_plru.v
rtl/jl2_regs.v
rtl/jl2_replay_q.v
rtl/jl2_req_arb.v
rtl/jl2_req_book.v
rtl/jl2_req_data.v
rtl/jl2_req_decide.v
rtl/jl2_req_lookup.v
rtl/jl2_req_pipe.v
rtl/jl2_rr_pick.v
rtl/jl2_snoop.v
rtl/jl2_snoop_lookup.v
rtl/jl2_tag_array.v
rtl/jl2_top.v
rtl/jl2_victim_buf.v
