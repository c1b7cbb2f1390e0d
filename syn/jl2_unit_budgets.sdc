# ============================================================================
# jl2_unit_budgets.sdc : unit port budgets, generated
# ============================================================================
# Written by syn/unit_budgets.py (make synth-budgets) from the slow-corner
# timing of the layout build of jl2_top with its units kept. Do not edit.
# Each list pairs a maximum delay in ps with the ports given it. The
# output delay of a driving port and the input delay of the ports it
# drives add up to the period of 2778.0 ps.

set unit_input_budgets(jl2_core_if) {
  428.4 {rsp_reserve[*]}
  456.1 {rsp_beat}
  518.4 {inv_line[*]}
  528.2 {init_done}
  572.9 {creq_grant}
  627.6 {rsp_valid}
  655.7 {rsp2_valid}
  798.0 {iq_marked_pending}
  987.4 {rsp_last}
  1055.5 {rsp_release[*]}
  1111.6 {rsp_id[*]}
  1182.6 {rsp_status[*]}
  1884.1 {rsp2_beat}
  2034.2 {inv_valid}
  2079.6 {rsp2_data[*]}
  2092.1 {rsp_data[*]}
}

set unit_output_budgets(jl2_core_if) {
  524.1 {creq_wstrb[*]}
  524.3 {creq_amo[*]}
  535.7 {creq_next_wstrb[*]}
  545.9 {creq_next_amo[*]}
  557.9 {creq_id[*]}
  565.8 {creq_wdata[*]}
  579.5 {creq_next_id[*]}
  587.6 {creq_next_wdata[*]}
  782.6 {creq_addr[*]}
  811.2 {creq_valid}
  827.5 {creq_next_addr[*]}
  831.4 {creq_next_valid}
  1239.4 {creq_op[*]}
  1265.2 {creq_size[*]}
  1265.9 {creq_next_op[*]}
  1278.5 {creq_next_size[*]}
  2143.2 {fence_wait}
  2183.8 {iq_mark}
  2278.2 {outstanding[*]}
  2339.7 {rsp_free[*]}
}

set unit_input_budgets(jl2_req_pipe) {
  309.2 {mshr_retire_idx[*]}
  318.2 {mshr_inst_idx[*]}
  359.7 {mshr_retire_valid}
  406.6 {mshr_free_vec[*]}
  408.5 {vb_line_flat[*]}
  430.3 {vb_free_vec[*]}
  438.3 {core_rsp_free[*]}
  453.7 {dc_wb_hold}
  473.6 {iq_line_flat[*]}
  480.4 {iq_valid_vec[*]}
  481.2 {mshr_drain_vec[*]}
  560.2 {vb_valid_vec[*]}
  602.5 {vb_free_idx[*]}
  660.0 {vb_free_valid}
  666.2 {mshr_inst_prim_op[*]}
  669.9 {tag_core_rd_row[*]}
  689.1 {mshr_inst_valid}
  714.7 {mshr_inst_prim_size64}
  733.5 {mshr_inst_prim_valid}
  818.8 {dc_rd_data1[*]}
  826.0 {dc_rd_data0[*]}
  932.4 {snp_op_valid}
  1083.0 {mshr_lk_idx[*]}
  1094.0 {iq_apply_idx[*]}
  1140.4 {mshr_inst_kind[*]}
  1152.6 {mshr_rsv_ways[*]}
  1212.7 {mshr_lk_hit}
  1255.7 {mshr_inst_aged}
  1281.5 {iq_apply_valid}
  1300.6 {iq_apply_urgent}
  1361.5 {mshr_lk_drain}
  1499.5 {core_creq_next_size[*]}
  1512.1 {core_creq_next_op[*]}
  1512.8 {core_creq_size[*]}
  1538.6 {core_creq_op[*]}
  1841.5 {mshr_fill_rd_data[*]}
  1946.6 {core_creq_next_valid}
  1950.5 {core_creq_next_addr[*]}
  1966.8 {core_creq_valid}
  1995.4 {core_creq_addr[*]}
  2005.9 {iq_apply_line[*]}
  2125.0 {snp_op_line[*]}
  2143.7 {mshr_inst_prim_beat}
  2151.4 {mshr_inst_line[*]}
  2168.6 {mshr_inst_prim_id[*]}
  2172.3 {snp_op_entry[*]}
  2187.8 {mshr_inst_state[*] mshr_inst_vic[*] mshr_inst_way[*]}
  2188.7 {snp_op_kind}
  2190.4 {core_creq_next_wdata[*]}
  2198.5 {core_creq_next_id[*]}
  2212.2 {core_creq_wdata[*]}
  2220.1 {core_creq_id[*]}
  2232.1 {core_creq_next_amo[*]}
  2242.3 {core_creq_next_wstrb[*]}
  2253.7 {core_creq_amo[*]}
  2253.9 {core_creq_wstrb[*]}
}

set unit_output_budgets(jl2_req_pipe) {
  421.3 {iq_apply_grant}
  597.1 {vb_data[*]}
  612.9 {mshr_fill_rd_en}
  675.8 {mshr_inst_grant}
  680.4 {snp_op_grant}
  685.9 {core_rsp_data[*]}
  698.4 {core_rsp2_data[*]}
  743.8 {core_inv_valid}
  774.4 {mshr_lr_release}
  779.4 {dc_wr_data[*]}
  830.4 {tag_core_rd_set[*]}
  867.7 {mshr_fill_rd_idx[*]}
  893.9 {core_rsp2_beat}
  962.1 {vb_alloc_valid}
  995.6 {snp_done_dirty}
  1001.7 {mshr_alloc_prim_size64}
  1021.4 {vb_alloc_line[*]}
  1134.3 {iq_drop_valid}
  1175.2 {vb_alloc_txn[0] vb_alloc_txn[1] vb_alloc_txn[2] vb_alloc_txn[3] vb_alloc_txn[5]}
  1184.2 {mshr_alloc_prim_valid}
  1198.2 {iq_apply_done_valid}
  1249.7 {snp_done_state[0] snp_done_state[1]}
  1350.7 {tag_core_rd_en}
  1372.9 {snp_done_valid}
  1412.6 {dc_rd_en[*]}
  1456.0 {snp_data_valid}
  1484.0 {mshr_alloc_prim_beat mshr_alloc_prim_id[*]}
  1500.5 {mshr_alloc_vic[*]}
  1523.7 {dc_wb_push_valid}
  1524.3 {mshr_alloc_state[*]}
  1566.4 {snp_done_data}
  1574.0 {snp_data_entry[*]}
  1595.4 {core_rsp_status[*]}
  1608.7 {mshr_line_lost_valid}
  1650.8 {tag_wr_en}
  1666.4 {core_rsp_id[*]}
  1686.7 {dc_wr_en[*]}
  1722.5 {core_rsp_release[*]}
  1734.5 {mshr_alloc_line[*]}
  1769.6 {snp_data[*]}
  1790.6 {core_rsp_last}
  1801.3 {dc_wb_kill_valid}
  1984.5 {iq_apply_done_idx[*]}
  2022.0 {dc_wb_kill_way[*]}
  2031.7 {mshr_alloc_prim_op[*]}
  2091.7 {snp_done_redo}
  2092.6 {vb_alloc_state[*]}
  2098.8 {mshr_tgt_park_valid}
  2101.5 {iq_drop_line[*]}
  2103.0 {snp_done_entry[*]}
  2111.7 {vb_data_valid}
  2115.5 {dc_wr_set[*]}
  2121.4 {dc_rd_bank_way[*]}
  2122.3 {core_rsp2_valid}
  2127.0 {vb_data_idx[*]}
  2140.6 {dc_wb_kill_set[*]}
  2141.3 {tag_wr_set[*]}
  2150.4 {core_rsp_valid}
  2164.4 {dc_rd_way[*]}
  2166.4 {dc_rd_set[*]}
  2175.9 {mshr_tgt_done_valid}
  2189.5 {mshr_tgt_park_write}
  2197.8 {mshr_alloc_kind[0] mshr_alloc_kind[1]}
  2203.0 {dc_rd_bank_set[1] dc_rd_bank_set[2] dc_rd_bank_set[3] dc_rd_bank_set[4] dc_rd_bank_set[5] dc_rd_bank_set[6] dc_rd_bank_set[8] dc_rd_bank_set[9] dc_rd_bank_set[10] dc_rd_bank_set[11] dc_rd_bank_set[12] dc_rd_bank_set[13] dc_rd_bank_set[15] dc_rd_bank_set[16] dc_rd_bank_set[17] dc_rd_bank_set[18] dc_rd_bank_set[19] dc_rd_bank_set[20] dc_rd_bank_set[22] dc_rd_bank_set[23] dc_rd_bank_set[24] dc_rd_bank_set[25] dc_rd_bank_set[26] dc_rd_bank_set[27]}
  2204.4 {vb_alloc_idx[*]}
  2205.1 {core_creq_grant}
  2209.8 {mshr_inst_done_valid}
  2211.7 {vb_alloc_kind[*]}
  2214.5 {mshr_alloc_way[*]}
  2225.8 {dc_wr_way[*]}
  2257.1 {mshr_alloc_valid}
  2259.6 {core_inv_line[*]}
  2270.7 {mshr_rsv_set[*]}
  2287.0 {tag_wr_row[*]}
  2291.7 {dc_wb_push_data[*]}
  2321.9 {core_rsp_beat}
  2340.3 {dc_wb_push_beat}
  2343.1 {dc_wb_push_way[*]}
  2344.2 {dc_wb_push_set[*] mshr_tgt_done_idx[*]}
  2349.6 {core_rsp_reserve[*]}
  2372.7 {mshr_lk_line[*]}
  2373.5 {mshr_line_lost_idx[*]}
  2382.1 {mshr_inst_done_idx[*]}
  2386.5 {mshr_alloc_idx[*]}
  2409.2 {mshr_tgt_park_join}
  2413.4 {mshr_tgt_park_idx[*]}
}

set unit_input_budgets(jl2_tag_array) {
  491.0 {wr_row[*]}
  636.7 {wr_set[*]}
  1127.2 {wr_en}
  1427.3 {core_rd_en}
  1947.6 {core_rd_set[*]}
  2171.1 {snp_rd_en}
  2177.7 {snp_rd_set[*]}
}

set unit_output_budgets(jl2_tag_array) {
  2102.5 {snp_rd_row[*]}
  2108.1 {core_rd_row[*]}
  2249.8 {init_done}
}

set unit_input_budgets(jl2_data_ctrl) {
  433.8 {wb_push_set[*]}
  434.9 {wb_push_way[*]}
  437.7 {wb_push_beat}
  486.3 {wb_push_data[*]}
  552.2 {wr_way[*]}
  575.0 {rd_bank_set[1] rd_bank_set[2] rd_bank_set[3] rd_bank_set[4] rd_bank_set[5] rd_bank_set[6] rd_bank_set[8] rd_bank_set[9] rd_bank_set[10] rd_bank_set[11] rd_bank_set[12] rd_bank_set[13] rd_bank_set[15] rd_bank_set[16] rd_bank_set[17] rd_bank_set[18] rd_bank_set[19] rd_bank_set[20] rd_bank_set[22] rd_bank_set[23] rd_bank_set[24] rd_bank_set[25] rd_bank_set[26] rd_bank_set[27]}
  611.6 {rd_set[*]}
  613.6 {rd_way[*]}
  637.4 {wb_kill_set[*]}
  656.6 {rd_bank_way[*]}
  662.5 {wr_set[*]}
  756.0 {wb_kill_way[*]}
  976.7 {wb_kill_valid}
  1091.3 {wr_en[*]}
  1254.3 {wb_push_valid}
  1365.4 {rd_en[*]}
  1998.6 {wr_data[*]}
}

set unit_output_budgets(jl2_data_ctrl) {
  1952.0 {rd_data0[*]}
  1959.2 {rd_data1[*]}
  2324.3 {wb_hold}
}

set unit_input_budgets(jl2_mshr) {
  364.6 {tgt_park_idx[*]}
  368.8 {tgt_park_join}
  391.5 {alloc_idx[*]}
  395.9 {inst_done_idx[*]}
  404.5 {line_lost_idx[*]}
  405.3 {lk_line[*]}
  433.8 {tgt_done_idx[*]}
  449.6 {iq_push_line[*]}
  473.6 {iq_line_flat[*]}
  480.4 {iq_valid_vec[*]}
  507.3 {rsv_set[*]}
  520.9 {alloc_valid}
  540.1 {dat_txn[*]}
  563.5 {alloc_way[*]}
  568.2 {inst_done_valid}
  579.0 {dat_line[*]}
  580.2 {alloc_kind[0] alloc_kind[1]}
  588.5 {tgt_park_write}
  602.1 {tgt_done_valid}
  602.5 {vic_free_idx[*]}
  604.0 {dat_valid}
  605.4 {dat_beat}
  605.7 {dat_state[*]}
  626.5 {rsp_txn[*]}
  660.0 {vic_free_valid}
  667.8 {rsp_op}
  671.7 {rsp_line[*]}
  679.2 {tgt_park_valid}
  746.3 {alloc_prim_op[*]}
  825.4 {rsp_valid}
  936.3 {rsp_state[*]}
  1043.5 {alloc_line[*]}
  1169.3 {line_lost_valid}
  1253.7 {alloc_state[*]}
  1277.5 {alloc_vic[*]}
  1294.0 {alloc_prim_beat alloc_prim_id[*]}
  1593.8 {alloc_prim_valid}
  1776.3 {alloc_prim_size64}
  1847.6 {ack_sent}
  1885.4 {req_sent}
  1910.3 {fill_rd_idx[*]}
  1914.2 {dat_data[*]}
  1970.9 {iq_push_valid}
  2003.6 {lr_release}
  2102.2 {inst_grant}
  2165.1 {fill_rd_en}
  2179.1 {req_blocked}
  2194.8 {ack_blocked}
}

set unit_output_budgets(jl2_mshr) {
  500.0 {ack_txn[0] ack_txn[1] ack_txn[2] ack_txn[3]}
  500.4 {ack_line[*]}
  590.2 {inst_state[*] inst_vic[*] inst_way[*]}
  601.6 {req_txn[0] req_txn[1] req_txn[2] req_txn[3]}
  602.0 {req_line[*]}
  606.0 {req_op[0] req_op[1]}
  609.4 {inst_prim_id[*]}
  611.7 {req_retain}
  626.6 {inst_line[*]}
  634.3 {inst_prim_beat}
  936.5 {fill_rd_data[*]}
  1203.8 {err_line[*]}
  1217.5 {req_queued}
  1267.7 {ack_queued}
  1270.3 {ack_valid}
  1340.3 {err_type[0] err_type[1] err_type[2]}
  1394.1 {err_valid}
  1416.5 {lk_drain}
  1420.7 {req_valid}
  1509.2 {dat_crd_return[*]}
  1522.3 {inst_aged}
  1565.3 {lk_hit}
  1625.4 {rsv_ways[*]}
  1637.6 {inst_kind[*]}
  1695.0 {lk_idx[*]}
  1864.0 {busy_count[0] busy_count[1] busy_count[2] busy_count[3] busy_count[4]}
  2044.5 {inst_prim_valid}
  2063.3 {inst_prim_size64}
  2088.9 {inst_valid}
  2111.8 {inst_prim_op[*]}
  2296.8 {drain_vec[*]}
  2371.4 {free_vec[*]}
  2418.3 {retire_valid}
  2459.8 {inst_idx[*]}
  2468.8 {retire_idx[*]}
}

set unit_input_budgets(jl2_victim_buf) {
  566.3 {alloc_kind[*]}
  573.6 {alloc_idx[*]}
  651.0 {data_idx[*]}
  666.3 {data_valid}
  676.8 {snp_op}
  685.4 {alloc_state[*]}
  750.7 {rsp_txn[*]}
  822.5 {rsp_op}
  859.9 {rsp_valid}
  987.6 {rsp_line[*]}
  1085.0 {snp_idx[*]}
  1560.2 {snp_valid}
  1576.5 {dat_sent}
  1602.8 {alloc_txn[0] alloc_txn[1] alloc_txn[2] alloc_txn[3] alloc_txn[5]}
  1756.6 {alloc_line[*]}
  1815.9 {alloc_valid}
  2093.2 {req_blocked}
  2127.1 {req_sent}
  2180.9 {data[*]}
}

set unit_output_budgets(jl2_victim_buf) {
  642.7 {req_txn[*]}
  654.1 {dat_state[*]}
  665.0 {dat_data[*]}
  668.5 {dat_txn[*]}
  684.7 {dat_beat}
  730.5 {req_op[*]}
  1122.0 {snp_data[*]}
  1363.0 {req_valid}
  1633.7 {err_type[0] err_type[1]}
  1762.4 {err_line[*]}
  1827.3 {req_line[*]}
  1896.3 {dat_valid}
  1984.2 {dat_line[*]}
  1989.9 {err_valid}
  2046.0 {busy_count[*]}
  2118.0 {free_valid}
  2175.5 {free_idx[*]}
  2217.8 {valid_vec[*]}
  2315.3 {state_flat[*]}
  2325.3 {data_vld_vec[*]}
  2347.7 {free_vec[*]}
  2369.5 {line_flat[*]}
}

set unit_input_budgets(jl2_snoop) {
  408.5 {vb_line_flat[*]}
  452.7 {vb_data_vld_vec[*]}
  462.7 {vb_state_flat[*]}
  473.6 {iq_line_flat[*]}
  480.4 {iq_valid_vec[*]}
  491.0 {tag_wr_row[*]}
  560.2 {vb_valid_vec[*]}
  636.1 {snp_in_valid}
  636.7 {tag_wr_set[*]}
  675.0 {snp_done_entry[*]}
  675.5 {tag_snp_rd_row[*]}
  686.3 {snp_done_redo}
  789.0 {snp_in_line[*]}
  1008.4 {snp_data[*]}
  1127.2 {tag_wr_en}
  1204.0 {snp_data_entry[*]}
  1211.6 {snp_done_data}
  1322.0 {snp_data_valid}
  1336.8 {iq_full}
  1405.1 {snp_done_valid}
  1405.8 {snp_in_op}
  1452.9 {snp_in_txn[*]}
  1528.3 {snp_done_state[0] snp_done_state[1]}
  1641.7 {snp_dat_sent}
  1656.0 {vb_snp_data[*]}
  1782.4 {snp_done_dirty}
  2097.6 {snp_op_grant}
  2209.4 {snp_rsp_sent}
}

set unit_output_budgets(jl2_snoop) {
  589.3 {snp_op_kind}
  600.3 {tag_snp_rd_set[*]}
  605.7 {snp_op_entry[*]}
  606.9 {tag_snp_rd_en}
  607.2 {snp_dat_data[*]}
  608.1 {snp_rsp_data}
  608.4 {snp_rsp_dirty}
  608.9 {snp_rsp_state[*]}
  625.2 {snp_rsp_txn[*]}
  626.0 {snp_rsp_line[*]}
  642.7 {snp_dat_line[*]}
  643.4 {snp_dat_txn[*]}
  651.7 {snp_dat_beat}
  653.0 {snp_op_line[*]}
  807.1 {iq_push_valid}
  1217.8 {vb_snp_valid}
  1693.0 {vb_snp_idx[*]}
  1845.6 {snp_op_valid}
  1873.0 {snp_rsp_valid}
  1981.6 {snp_dat_valid}
  2040.7 {snp_busy_count[*]}
  2051.6 {snp_crd_return[*]}
  2101.2 {vb_snp_op}
  2328.4 {iq_push_line[*]}
}

set unit_input_budgets(jl2_inv_queue) {
  449.6 {iq_push_line[*]}
  594.2 {iq_mark}
  601.7 {msg_wait}
  634.8 {fence_wait}
  676.5 {iq_drop_line[*]}
  793.5 {iq_apply_done_idx[*]}
  1579.8 {iq_apply_done_valid}
  1643.7 {iq_drop_valid}
  1970.9 {iq_push_valid}
  2356.7 {iq_apply_grant}
}

set unit_output_budgets(jl2_inv_queue) {
  772.1 {iq_apply_line[*]}
  1441.2 {iq_full}
  1477.4 {iq_apply_urgent}
  1496.5 {iq_apply_valid}
  1684.0 {iq_apply_idx[*]}
  1980.0 {iq_marked_pending}
  2086.8 {count[*]}
  2297.6 {iq_valid_vec[*]}
  2304.4 {iq_line_flat[*]}
}

set unit_input_budgets(jl2_fabric_if) {
  473.6 {iq_line_flat[*]}
  480.4 {iq_valid_vec[*]}
  528.2 {init_done}
  726.4 {snp_crd_return[*]}
  793.8 {vb_dat_line[*]}
  796.4 {snp_dat_valid}
  881.7 {vb_dat_valid}
  905.0 {snp_rsp_valid}
  950.7 {vb_req_line[*]}
  1268.8 {mshr_dat_crd_return[*]}
  1357.3 {mshr_req_valid}
  1415.0 {vb_req_valid}
  1507.7 {mshr_ack_valid}
  1510.3 {mshr_ack_queued}
  1560.5 {mshr_req_queued}
  2047.5 {vb_req_op[*]}
  2093.3 {vb_dat_beat}
  2109.5 {vb_dat_txn[*]}
  2113.0 {vb_dat_data[*]}
  2123.9 {vb_dat_state[*]}
  2126.3 {snp_dat_beat}
  2134.6 {snp_dat_txn[*]}
  2135.3 {snp_dat_line[*] vb_req_txn[*]}
  2152.0 {snp_rsp_line[*]}
  2152.8 {snp_rsp_txn[*]}
  2166.3 {mshr_req_retain}
  2169.1 {snp_rsp_state[*]}
  2169.6 {snp_rsp_dirty}
  2169.9 {snp_rsp_data}
  2170.8 {snp_dat_data[*]}
  2172.0 {mshr_req_op[0] mshr_req_op[1]}
  2176.0 {mshr_req_line[*]}
  2176.4 {mshr_req_txn[0] mshr_req_txn[1] mshr_req_txn[2] mshr_req_txn[3]}
  2277.6 {mshr_ack_line[*]}
  2278.0 {mshr_ack_txn[0] mshr_ack_txn[1] mshr_ack_txn[2] mshr_ack_txn[3]}
}

set unit_output_budgets(jl2_fabric_if) {
  568.6 {snp_rsp_sent}
  583.2 {mshr_ack_blocked}
  598.9 {mshr_req_blocked}
  650.9 {vb_req_sent}
  684.8 {vb_req_blocked}
  863.8 {mshr_dat_data[*]}
  892.6 {mshr_req_sent}
  930.4 {mshr_ack_sent}
  1136.3 {snp_dat_sent}
  1201.5 {vb_dat_sent}
  1256.5 {err_line[*]}
  1325.1 {snp_in_txn[*]}
  1372.2 {snp_in_op}
  1741.9 {err_type[0] err_type[1]}
  1790.4 {vb_rsp_line[*]}
  1841.7 {mshr_rsp_state[*]}
  1918.1 {vb_rsp_valid}
  1952.6 {mshr_rsp_valid}
  1955.5 {vb_rsp_op}
  1989.0 {snp_in_line[*]}
  2027.3 {vb_rsp_txn[*]}
  2086.2 {err_valid}
  2106.3 {mshr_rsp_line[*]}
  2110.2 {mshr_rsp_op}
  2141.9 {snp_in_valid}
  2151.5 {mshr_rsp_txn[*]}
  2172.3 {mshr_dat_state[*]}
  2172.6 {mshr_dat_beat}
  2174.0 {mshr_dat_valid}
  2176.3 {iq_msg_wait}
  2199.0 {mshr_dat_line[*]}
  2237.9 {mshr_dat_txn[*]}
}

set unit_input_budgets(jl2_regs) {
  499.8 {outstanding[*]}
  528.2 {init_done}
  691.2 {iq_count[*]}
  691.8 {fabric_err_valid}
  732.0 {victim_busy[*]}
  737.3 {snoop_busy[*]}
  788.1 {victim_err_valid}
  914.0 {mshr_busy[0] mshr_busy[1] mshr_busy[2] mshr_busy[3] mshr_busy[4]}
  1015.6 {victim_err_line[*]}
  1036.1 {fabric_err_type[0] fabric_err_type[1]}
  1144.3 {victim_err_type[0] victim_err_type[1]}
  1383.9 {mshr_err_valid}
  1437.7 {mshr_err_type[0] mshr_err_type[1] mshr_err_type[2]}
  1521.5 {fabric_err_line[*]}
  1574.2 {mshr_err_line[*]}
}

set unit_output_budgets(jl2_regs) {
}
