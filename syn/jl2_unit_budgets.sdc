# ============================================================================
# jl2_unit_budgets.sdc : unit port budgets, generated
# ============================================================================
# Written by syn/unit_budgets.py (make synth-budgets) from the slow-corner
# timing of the layout build of jl2_top with its units kept. Do not edit.
# Each list pairs a maximum delay in ps with the ports given it. The
# output delay of a driving port and the input delay of the ports it
# drives add up to the period of 2778.0 ps.

set unit_input_budgets(jl2_core_if) {
  419.5 {rsp_reserve[*]}
  479.9 {rsp_beat}
  512.2 {inv_line[*]}
  545.0 {init_done}
  548.4 {creq_grant}
  619.2 {rsp_valid}
  652.6 {rsp2_valid}
  749.2 {iq_marked_pending}
  986.4 {rsp_last}
  1065.1 {rsp_release[*]}
  1111.6 {rsp_id[*]}
  1198.5 {rsp_status[*]}
  1821.0 {rsp2_beat}
  2070.4 {rsp2_data[*]}
  2088.0 {inv_valid}
  2090.8 {rsp_data[*]}
}

set unit_output_budgets(jl2_core_if) {
  521.7 {creq_wstrb[*]}
  534.7 {creq_next_wstrb[*]}
  542.8 {creq_amo[*]}
  564.2 {creq_next_amo[*]}
  565.9 {creq_wdata[*]}
  585.9 {creq_id[*]}
  587.5 {creq_next_wdata[*]}
  607.4 {creq_next_id[*]}
  791.6 {creq_addr[*]}
  823.7 {creq_next_valid}
  835.6 {creq_next_addr[*]}
  1031.1 {creq_valid}
  1320.3 {creq_op[*]}
  1336.0 {creq_size[*]}
  1344.6 {creq_next_op[*]}
  1347.2 {creq_next_size[*]}
  2159.2 {fence_wait}
  2199.8 {iq_mark}
  2278.2 {outstanding[*]}
  2349.0 {rsp_free[*]}
}

set unit_input_budgets(jl2_req_pipe) {
  280.2 {mshr_inst_idx[*]}
  340.6 {mshr_retire_idx[*]}
  350.7 {mshr_retire_valid}
  400.3 {vb_line_flat[*]}
  422.6 {dc_wb_hold}
  425.6 {vb_free_vec[*]}
  429.0 {core_rsp_free[*]}
  436.6 {mshr_free_vec[*]}
  446.4 {mshr_drain_vec[*]}
  462.8 {iq_line_flat[*]}
  473.9 {iq_valid_vec[*]}
  560.0 {vb_valid_vec[*]}
  582.0 {vb_free_idx[*]}
  643.3 {mshr_inst_valid}
  667.1 {tag_core_rd_row[*]}
  679.5 {vb_free_valid}
  682.9 {mshr_inst_prim_op[*]}
  739.2 {mshr_inst_prim_size64}
  759.9 {mshr_inst_prim_valid}
  826.3 {dc_rd_data0[*]}
  834.3 {dc_rd_data1[*]}
  885.8 {snp_op_valid}
  1037.1 {iq_apply_idx[*]}
  1081.2 {mshr_lk_idx[*]}
  1102.2 {mshr_inst_kind[*]}
  1149.2 {mshr_rsv_ways[*]}
  1205.2 {mshr_lk_hit}
  1221.5 {iq_apply_valid}
  1235.3 {iq_apply_urgent}
  1324.8 {mshr_inst_aged}
  1339.6 {mshr_lk_drain}
  1430.8 {core_creq_next_size[*]}
  1433.4 {core_creq_next_op[*]}
  1442.0 {core_creq_size[*]}
  1457.7 {core_creq_op[*]}
  1746.9 {core_creq_valid}
  1841.5 {mshr_fill_rd_data[*]}
  1942.4 {core_creq_next_addr[*]}
  1954.3 {core_creq_next_valid}
  1986.4 {core_creq_addr[*]}
  1999.3 {iq_apply_line[*]}
  2125.0 {snp_op_line[*]}
  2158.2 {mshr_inst_prim_beat}
  2170.6 {core_creq_next_id[*]}
  2172.3 {snp_op_entry[*]}
  2183.0 {mshr_inst_line[*] mshr_inst_prim_id[*]}
  2188.7 {snp_op_kind}
  2190.5 {core_creq_next_wdata[*]}
  2192.1 {core_creq_id[*]}
  2197.6 {mshr_inst_state[*]}
  2202.1 {mshr_inst_way[*]}
  2202.3 {mshr_inst_vic[*]}
  2212.1 {core_creq_wdata[*]}
  2213.8 {core_creq_next_amo[*]}
  2235.2 {core_creq_amo[*]}
  2243.3 {core_creq_next_wstrb[*]}
  2256.3 {core_creq_wstrb[*]}
}

set unit_output_budgets(jl2_req_pipe) {
  412.5 {iq_apply_grant}
  596.9 {vb_data[*]}
  627.9 {mshr_fill_rd_en}
  650.1 {mshr_inst_grant}
  658.9 {snp_op_grant}
  687.2 {core_rsp_data[*]}
  690.0 {core_inv_valid}
  707.6 {core_rsp2_data[*]}
  720.5 {mshr_lr_release}
  779.4 {dc_wr_data[*]}
  830.4 {tag_core_rd_set[*]}
  867.7 {mshr_fill_rd_idx[*]}
  921.6 {vb_alloc_valid}
  957.0 {core_rsp2_beat}
  995.6 {snp_done_dirty}
  999.6 {mshr_alloc_prim_size64}
  1023.1 {vb_alloc_line[*]}
  1103.5 {iq_apply_done_valid}
  1139.3 {mshr_alloc_prim_valid}
  1160.1 {iq_drop_valid}
  1175.2 {vb_alloc_txn[0] vb_alloc_txn[1] vb_alloc_txn[2] vb_alloc_txn[3] vb_alloc_txn[5]}
  1249.7 {snp_done_state[0] snp_done_state[1]}
  1274.1 {snp_done_valid}
  1314.1 {dc_rd_en[*]}
  1350.7 {tag_core_rd_en}
  1423.9 {mshr_line_lost_valid}
  1456.0 {snp_data_valid}
  1484.0 {mshr_alloc_prim_beat mshr_alloc_prim_id[*]}
  1500.5 {mshr_alloc_vic[*]}
  1511.7 {mshr_alloc_state[*]}
  1528.2 {dc_wb_push_valid}
  1556.9 {tag_wr_en}
  1566.4 {snp_done_data}
  1574.0 {snp_data_entry[*]}
  1579.5 {core_rsp_status[*]}
  1593.5 {dc_wr_en[*]}
  1666.4 {core_rsp_id[*]}
  1712.9 {core_rsp_release[*]}
  1763.8 {snp_data[*]}
  1791.6 {core_rsp_last}
  1806.6 {dc_wb_kill_valid}
  1820.4 {mshr_alloc_line[*]}
  1984.5 {iq_apply_done_idx[*]}
  2022.1 {dc_wb_kill_way[*]}
  2028.1 {mshr_alloc_prim_op[*]}
  2091.7 {snp_done_redo}
  2092.6 {vb_alloc_state[*]}
  2101.5 {iq_drop_line[*]}
  2103.0 {snp_done_entry[*]}
  2111.7 {vb_data_valid}
  2115.5 {dc_wr_set[*]}
  2121.5 {dc_rd_bank_way[*]}
  2125.4 {core_rsp2_valid}
  2127.0 {vb_data_idx[*]}
  2128.5 {mshr_tgt_done_valid}
  2137.5 {mshr_inst_done_valid}
  2140.7 {dc_wb_kill_set[*]}
  2141.6 {tag_wr_set[*]}
  2158.3 {mshr_tgt_park_valid}
  2158.8 {core_rsp_valid}
  2164.4 {dc_rd_way[*]}
  2166.4 {dc_rd_set[*]}
  2185.2 {mshr_tgt_park_write}
  2196.3 {dc_rd_bank_set[1] dc_rd_bank_set[2] dc_rd_bank_set[3] dc_rd_bank_set[4] dc_rd_bank_set[5] dc_rd_bank_set[6] dc_rd_bank_set[8] dc_rd_bank_set[9] dc_rd_bank_set[10] dc_rd_bank_set[11] dc_rd_bank_set[12] dc_rd_bank_set[13] dc_rd_bank_set[15] dc_rd_bank_set[16] dc_rd_bank_set[17] dc_rd_bank_set[18] dc_rd_bank_set[19] dc_rd_bank_set[20] dc_rd_bank_set[22] dc_rd_bank_set[23] dc_rd_bank_set[24] dc_rd_bank_set[25] dc_rd_bank_set[26] dc_rd_bank_set[27]}
  2204.6 {mshr_alloc_way[*]}
  2210.0 {dc_wr_way[*]}
  2211.1 {vb_alloc_idx[*]}
  2217.0 {mshr_alloc_kind[0] mshr_alloc_kind[1]}
  2224.5 {vb_alloc_kind[*]}
  2229.6 {core_creq_grant}
  2265.8 {core_inv_line[*]}
  2265.9 {mshr_rsv_set[*]}
  2288.7 {tag_wr_row[*]}
  2294.2 {dc_wb_push_data[*]}
  2298.1 {core_rsp_beat}
  2306.5 {mshr_alloc_valid}
  2327.0 {dc_wb_push_beat}
  2340.4 {dc_wb_push_way[*]}
  2341.7 {dc_wb_push_set[*]}
  2346.5 {mshr_tgt_done_idx[*]}
  2358.5 {core_rsp_reserve[*]}
  2374.0 {mshr_lk_line[*]}
  2379.1 {mshr_line_lost_idx[*]}
  2381.4 {mshr_inst_done_idx[*]}
  2382.8 {mshr_alloc_idx[*]}
  2398.9 {mshr_tgt_park_join}
  2405.9 {mshr_tgt_park_idx[*]}
}

set unit_input_budgets(jl2_tag_array) {
  489.3 {wr_row[*]}
  636.4 {wr_set[*]}
  1221.1 {wr_en}
  1427.3 {core_rd_en}
  1947.6 {core_rd_set[*]}
  2171.1 {snp_rd_en}
  2177.7 {snp_rd_set[*]}
}

set unit_output_budgets(jl2_tag_array) {
  2102.5 {snp_rd_row[*]}
  2110.9 {core_rd_row[*]}
  2233.0 {init_done}
}

set unit_input_budgets(jl2_data_ctrl) {
  436.3 {wb_push_set[*]}
  437.6 {wb_push_way[*]}
  451.0 {wb_push_beat}
  483.8 {wb_push_data[*]}
  568.0 {wr_way[*]}
  581.7 {rd_bank_set[1] rd_bank_set[2] rd_bank_set[3] rd_bank_set[4] rd_bank_set[5] rd_bank_set[6] rd_bank_set[8] rd_bank_set[9] rd_bank_set[10] rd_bank_set[11] rd_bank_set[12] rd_bank_set[13] rd_bank_set[15] rd_bank_set[16] rd_bank_set[17] rd_bank_set[18] rd_bank_set[19] rd_bank_set[20] rd_bank_set[22] rd_bank_set[23] rd_bank_set[24] rd_bank_set[25] rd_bank_set[26] rd_bank_set[27]}
  611.6 {rd_set[*]}
  613.6 {rd_way[*]}
  637.3 {wb_kill_set[*]}
  656.5 {rd_bank_way[*]}
  662.5 {wr_set[*]}
  755.9 {wb_kill_way[*]}
  971.4 {wb_kill_valid}
  1184.5 {wr_en[*]}
  1249.8 {wb_push_valid}
  1463.9 {rd_en[*]}
  1998.6 {wr_data[*]}
}

set unit_output_budgets(jl2_data_ctrl) {
  1943.7 {rd_data1[*]}
  1951.7 {rd_data0[*]}
  2355.4 {wb_hold}
}

set unit_input_budgets(jl2_mshr) {
  372.1 {tgt_park_idx[*]}
  379.1 {tgt_park_join}
  395.2 {alloc_idx[*]}
  396.6 {inst_done_idx[*]}
  398.9 {line_lost_idx[*]}
  404.0 {lk_line[*]}
  431.5 {tgt_done_idx[*]}
  449.6 {iq_push_line[*]}
  462.8 {iq_line_flat[*]}
  471.5 {alloc_valid}
  473.9 {iq_valid_vec[*]}
  512.1 {rsv_set[*]}
  527.8 {dat_txn[*]}
  561.0 {alloc_kind[0] alloc_kind[1]}
  573.4 {alloc_way[*]}
  582.0 {vic_free_idx[*]}
  592.8 {tgt_park_write}
  595.1 {dat_line[*]}
  602.4 {dat_state[*]}
  605.8 {dat_beat}
  611.8 {dat_valid}
  619.7 {tgt_park_valid}
  622.6 {rsp_txn[*]}
  640.5 {inst_done_valid}
  649.5 {tgt_done_valid}
  659.6 {rsp_op}
  679.5 {vic_free_valid}
  700.3 {rsp_line[*]}
  739.0 {rsp_valid}
  749.9 {alloc_prim_op[*]}
  957.6 {alloc_line[*]}
  958.2 {rsp_state[*]}
  1266.3 {alloc_state[*]}
  1277.5 {alloc_vic[*]}
  1294.0 {alloc_prim_beat alloc_prim_id[*]}
  1354.1 {line_lost_valid}
  1638.7 {alloc_prim_valid}
  1778.4 {alloc_prim_size64}
  1812.0 {ack_sent}
  1877.3 {req_sent}
  1910.3 {fill_rd_idx[*]}
  1914.2 {dat_data[*]}
  1971.1 {iq_push_valid}
  2057.5 {lr_release}
  2127.9 {inst_grant}
  2150.1 {fill_rd_en}
  2167.1 {req_blocked}
  2177.2 {ack_blocked}
}

set unit_output_budgets(jl2_mshr) {
  506.4 {ack_txn[0] ack_txn[1] ack_txn[2] ack_txn[3]}
  519.4 {ack_line[*]}
  575.7 {inst_vic[*]}
  575.9 {inst_way[*]}
  580.4 {inst_state[*]}
  595.0 {inst_line[*] inst_prim_id[*]}
  605.1 {req_txn[0] req_txn[1] req_txn[2] req_txn[3]}
  612.4 {req_op[0] req_op[1]}
  619.8 {inst_prim_beat}
  620.4 {req_line[*]}
  630.9 {req_retain}
  936.5 {fill_rd_data[*]}
  1199.3 {err_line[*]}
  1213.3 {req_queued}
  1286.1 {ack_valid}
  1331.2 {ack_queued}
  1340.3 {err_type[0] err_type[1] err_type[2]}
  1402.4 {err_valid}
  1438.4 {lk_drain}
  1453.2 {inst_aged}
  1572.8 {lk_hit}
  1627.8 {dat_crd_return[*]}
  1628.8 {rsv_ways[*]}
  1658.1 {req_valid}
  1675.8 {inst_kind[*]}
  1696.8 {lk_idx[*]}
  1851.8 {busy_count[0] busy_count[1] busy_count[2] busy_count[3] busy_count[4]}
  2018.1 {inst_prim_valid}
  2038.8 {inst_prim_size64}
  2095.1 {inst_prim_op[*]}
  2134.7 {inst_valid}
  2331.6 {drain_vec[*]}
  2341.4 {free_vec[*]}
  2427.3 {retire_valid}
  2437.4 {retire_idx[*]}
  2497.8 {inst_idx[*]}
}

set unit_input_budgets(jl2_victim_buf) {
  553.5 {alloc_kind[*]}
  566.9 {alloc_idx[*]}
  651.0 {data_idx[*]}
  666.3 {data_valid}
  676.5 {snp_op}
  685.4 {alloc_state[*]}
  762.3 {rsp_txn[*]}
  822.5 {rsp_op}
  873.9 {rsp_valid}
  978.0 {rsp_line[*]}
  1084.7 {snp_idx[*]}
  1560.2 {snp_valid}
  1602.8 {alloc_txn[0] alloc_txn[1] alloc_txn[2] alloc_txn[3] alloc_txn[5]}
  1603.8 {dat_sent}
  1754.9 {alloc_line[*]}
  1856.4 {alloc_valid}
  2094.1 {req_blocked}
  2126.3 {req_sent}
  2181.1 {data[*]}
}

set unit_output_budgets(jl2_victim_buf) {
  627.0 {dat_state[*]}
  636.6 {dat_data[*]}
  638.3 {dat_txn[*]}
  639.0 {req_txn[*]}
  657.9 {dat_beat}
  730.5 {req_op[*]}
  1122.0 {snp_data[*]}
  1431.6 {req_valid}
  1575.0 {err_type[0] err_type[1]}
  1763.2 {err_line[*]}
  1831.9 {req_line[*]}
  1879.3 {dat_valid}
  1999.4 {dat_line[*]}
  2006.3 {err_valid}
  2045.1 {busy_count[*]}
  2098.5 {free_valid}
  2196.0 {free_idx[*]}
  2218.0 {valid_vec[*]}
  2315.3 {state_flat[*]}
  2325.2 {data_vld_vec[*]}
  2352.4 {free_vec[*]}
  2377.7 {line_flat[*]}
}

set unit_input_budgets(jl2_snoop) {
  400.3 {vb_line_flat[*]}
  452.8 {vb_data_vld_vec[*]}
  462.7 {vb_state_flat[*]}
  462.8 {iq_line_flat[*]}
  473.9 {iq_valid_vec[*]}
  489.3 {tag_wr_row[*]}
  560.0 {vb_valid_vec[*]}
  636.1 {snp_in_valid}
  636.4 {tag_wr_set[*]}
  675.0 {snp_done_entry[*]}
  675.5 {tag_snp_rd_row[*]}
  686.3 {snp_done_redo}
  789.0 {snp_in_line[*]}
  1014.2 {snp_data[*]}
  1204.0 {snp_data_entry[*]}
  1211.6 {snp_done_data}
  1221.1 {tag_wr_en}
  1322.0 {snp_data_valid}
  1335.1 {iq_full}
  1405.8 {snp_in_op}
  1452.9 {snp_in_txn[*]}
  1503.9 {snp_done_valid}
  1528.3 {snp_done_state[0] snp_done_state[1]}
  1656.0 {vb_snp_data[*]}
  1670.8 {snp_dat_sent}
  1782.4 {snp_done_dirty}
  2119.1 {snp_op_grant}
  2186.6 {snp_rsp_sent}
}

set unit_output_budgets(jl2_snoop) {
  589.3 {snp_op_kind}
  600.3 {tag_snp_rd_set[*]}
  605.7 {snp_op_entry[*]}
  606.9 {tag_snp_rd_en}
  608.1 {snp_rsp_data}
  608.4 {snp_rsp_dirty}
  608.9 {snp_rsp_state[*]}
  625.2 {snp_rsp_txn[*]}
  626.0 {snp_rsp_line[*]}
  628.4 {snp_dat_data[*]}
  653.0 {snp_op_line[*]}
  658.0 {snp_dat_txn[*]}
  664.2 {snp_dat_line[*]}
  673.2 {snp_dat_beat}
  806.9 {iq_push_valid}
  1217.8 {vb_snp_valid}
  1693.3 {vb_snp_idx[*]}
  1888.0 {snp_rsp_valid}
  1892.2 {snp_op_valid}
  1988.5 {snp_dat_valid}
  2009.1 {snp_busy_count[*]}
  2051.8 {snp_crd_return[*]}
  2101.5 {vb_snp_op}
  2328.4 {iq_push_line[*]}
}

set unit_input_budgets(jl2_inv_queue) {
  449.6 {iq_push_line[*]}
  578.2 {iq_mark}
  585.7 {msg_wait}
  618.8 {fence_wait}
  676.5 {iq_drop_line[*]}
  793.5 {iq_apply_done_idx[*]}
  1617.9 {iq_drop_valid}
  1674.5 {iq_apply_done_valid}
  1971.1 {iq_push_valid}
  2365.5 {iq_apply_grant}
}

set unit_output_budgets(jl2_inv_queue) {
  778.7 {iq_apply_line[*]}
  1442.9 {iq_full}
  1542.7 {iq_apply_urgent}
  1556.5 {iq_apply_valid}
  1740.9 {iq_apply_idx[*]}
  2028.8 {iq_marked_pending}
  2086.8 {count[*]}
  2304.1 {iq_valid_vec[*]}
  2315.2 {iq_line_flat[*]}
}

set unit_input_budgets(jl2_fabric_if) {
  462.8 {iq_line_flat[*]}
  473.9 {iq_valid_vec[*]}
  545.0 {init_done}
  726.2 {snp_crd_return[*]}
  778.6 {vb_dat_line[*]}
  789.5 {snp_dat_valid}
  890.0 {snp_rsp_valid}
  898.7 {vb_dat_valid}
  946.1 {vb_req_line[*]}
  1119.9 {mshr_req_valid}
  1150.2 {mshr_dat_crd_return[*]}
  1346.4 {vb_req_valid}
  1446.8 {mshr_ack_queued}
  1491.9 {mshr_ack_valid}
  1564.7 {mshr_req_queued}
  2047.5 {vb_req_op[*]}
  2104.8 {snp_dat_beat}
  2113.8 {snp_dat_line[*]}
  2120.0 {snp_dat_txn[*]}
  2120.1 {vb_dat_beat}
  2139.0 {vb_req_txn[*]}
  2139.7 {vb_dat_txn[*]}
  2141.4 {vb_dat_data[*]}
  2147.1 {mshr_req_retain}
  2149.6 {snp_dat_data[*]}
  2151.0 {vb_dat_state[*]}
  2152.0 {snp_rsp_line[*]}
  2152.8 {snp_rsp_txn[*]}
  2157.6 {mshr_req_line[*]}
  2165.6 {mshr_req_op[0] mshr_req_op[1]}
  2169.1 {snp_rsp_state[*]}
  2169.6 {snp_rsp_dirty}
  2169.9 {snp_rsp_data}
  2172.9 {mshr_req_txn[0] mshr_req_txn[1] mshr_req_txn[2] mshr_req_txn[3]}
  2258.6 {mshr_ack_line[*]}
  2271.6 {mshr_ack_txn[0] mshr_ack_txn[1] mshr_ack_txn[2] mshr_ack_txn[3]}
}

set unit_output_budgets(jl2_fabric_if) {
  591.4 {snp_rsp_sent}
  600.8 {mshr_ack_blocked}
  610.9 {mshr_req_blocked}
  651.7 {vb_req_sent}
  683.9 {vb_req_blocked}
  863.8 {mshr_dat_data[*]}
  900.7 {mshr_req_sent}
  966.0 {mshr_ack_sent}
  1107.2 {snp_dat_sent}
  1174.2 {vb_dat_sent}
  1256.5 {err_line[*]}
  1325.1 {snp_in_txn[*]}
  1372.2 {snp_in_op}
  1673.5 {err_type[0] err_type[1]}
  1800.0 {vb_rsp_line[*]}
  1819.8 {mshr_rsp_state[*]}
  1904.1 {vb_rsp_valid}
  1955.5 {vb_rsp_op}
  1989.0 {snp_in_line[*]}
  2015.7 {vb_rsp_txn[*]}
  2039.0 {mshr_rsp_valid}
  2077.7 {mshr_rsp_line[*]}
  2086.8 {err_valid}
  2118.4 {mshr_rsp_op}
  2141.9 {snp_in_valid}
  2155.4 {mshr_rsp_txn[*]}
  2166.2 {mshr_dat_valid}
  2172.2 {mshr_dat_beat}
  2175.6 {mshr_dat_state[*]}
  2182.9 {mshr_dat_line[*]}
  2192.3 {iq_msg_wait}
  2250.2 {mshr_dat_txn[*]}
}

set unit_input_budgets(jl2_regs) {
  499.8 {outstanding[*]}
  545.0 {init_done}
  691.2 {fabric_err_valid iq_count[*]}
  732.9 {victim_busy[*]}
  768.9 {snoop_busy[*]}
  771.7 {victim_err_valid}
  926.2 {mshr_busy[0] mshr_busy[1] mshr_busy[2] mshr_busy[3] mshr_busy[4]}
  1014.8 {victim_err_line[*]}
  1104.5 {fabric_err_type[0] fabric_err_type[1]}
  1203.0 {victim_err_type[0] victim_err_type[1]}
  1375.6 {mshr_err_valid}
  1437.7 {mshr_err_type[0] mshr_err_type[1] mshr_err_type[2]}
  1521.5 {fabric_err_line[*]}
  1578.7 {mshr_err_line[*]}
}

set unit_output_budgets(jl2_regs) {
}
