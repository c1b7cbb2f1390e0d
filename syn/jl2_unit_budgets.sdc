# ============================================================================
# jl2_unit_budgets.sdc : unit port budgets, generated
# ============================================================================
# Written by syn/unit_budgets.py (make synth-budgets) from the slow-corner
# timing of the layout build of jl2_top with its units kept. Do not edit.
# Each list pairs a maximum delay in ps with the ports given it. The
# output delay of a driving port and the input delay of the ports it
# drives add up to the period of 2778.0 ps.

set unit_input_budgets(jl2_core_if) {
  196.5 {rsp_reserve[1]}
  207.9 {rsp_reserve[0]}
  211.1 {rsp_beat}
  249.3 {init_done}
  254.4 {inv_line[30]}
  254.6 {inv_line[20]}
  254.9 {inv_line[19]}
  255.4 {inv_line[32]}
  255.8 {inv_line[38]}
  256.2 {inv_line[16]}
  256.3 {inv_line[14]}
  257.3 {inv_line[18]}
  258.6 {inv_line[25]}
  259.2 {inv_line[17]}
  259.5 {inv_line[23]}
  259.6 {inv_line[31]}
  259.7 {inv_line[34]}
  259.9 {inv_line[29]}
  260.4 {inv_line[22]}
  260.6 {inv_line[8] inv_line[28]}
  260.7 {inv_line[11]}
  260.8 {inv_line[9] inv_line[26] inv_line[36]}
  261.0 {inv_line[40]}
  261.1 {inv_line[37]}
  261.4 {inv_line[10]}
  261.6 {inv_line[24]}
  262.7 {inv_line[35]}
  264.3 {inv_line[33]}
  264.9 {inv_line[21]}
  265.6 {inv_line[15]}
  265.8 {inv_line[39]}
  266.2 {inv_line[41]}
  266.3 {inv_line[12]}
  266.5 {inv_line[7]}
  266.6 {inv_line[27]}
  267.1 {inv_line[13]}
  271.9 {inv_line[0]}
  275.3 {inv_line[5]}
  279.1 {inv_line[3]}
  281.9 {inv_line[2]}
  283.0 {inv_line[4]}
  283.9 {inv_line[1]}
  322.8 {creq_grant}
  416.9 {rsp_valid}
  533.5 {rsp2_valid}
  798.0 {iq_marked_pending}
  987.4 {rsp_last}
  1055.5 {rsp_release[1]}
  1107.2 {rsp_release[0]}
  1111.6 {rsp_id[*]}
  1182.6 {rsp_status[1]}
  1279.3 {rsp_status[0]}
  1833.1 {inv_line[6]}
  1884.1 {rsp2_beat}
  2034.2 {inv_valid}
  2079.6 {rsp2_data[7] rsp2_data[71] rsp2_data[100] rsp2_data[135] rsp2_data[165] rsp2_data[199] rsp2_data[229]}
  2079.8 {rsp2_data[37]}
  2080.3 {rsp2_data[101]}
  2080.8 {rsp2_data[36] rsp2_data[164] rsp2_data[228]}
  2093.6 {rsp2_data[67]}
  2093.8 {rsp2_data[5] rsp2_data[69]}
  2115.2 {rsp_data[241]}
  2115.3 {rsp_data[234] rsp_data[248]}
  2115.6 {rsp_data[227] rsp_data[242]}
  2115.7 {rsp_data[232] rsp_data[237]}
  2115.8 {rsp_data[231]}
  2115.9 {rsp2_data[11] rsp2_data[128] rsp2_data[130] rsp2_data[139] rsp2_data[192] rsp2_data[194] rsp2_data[203]}
  2116.0 {rsp_data[246] rsp_data[250]}
  2116.1 {rsp_data[113] rsp_data[244]}
  2116.2 {rsp2_data[196] rsp_data[25] rsp_data[49] rsp_data[153]}
  2116.3 {rsp_data[239]}
  2116.5 {rsp_data[58] rsp_data[186]}
  2116.6 {rsp_data[0] rsp_data[78] rsp_data[206]}
  2116.7 {rsp_data[89] rsp_data[217]}
  2116.8 {rsp_data[235]}
  2117.0 {rsp_data[42] rsp_data[114] rsp_data[245]}
  2117.1 {rsp_data[14] rsp_data[31] rsp_data[159]}
  2117.2 {rsp_data[120] rsp_data[243]}
  2117.3 {rsp_data[106]}
  2117.4 {rsp_data[50] rsp_data[95] rsp_data[142] rsp_data[178] rsp_data[223]}
  2117.6 {rsp_data[177]}
  2117.7 {rsp_data[46] rsp_data[171]}
  2117.8 {rsp_data[77] rsp_data[90] rsp_data[218]}
  2117.9 {rsp_data[6] rsp_data[122] rsp_data[134]}
  2118.0 {rsp_data[99] rsp_data[104] rsp_data[163] rsp_data[198] rsp_data[205]}
  2118.1 {rsp_data[27] rsp_data[52] rsp_data[70] rsp_data[91] rsp_data[116] rsp_data[219]}
  2118.2 {rsp_data[35] rsp_data[82]}
  2118.3 {rsp_data[18] rsp_data[110] rsp_data[146]}
  2118.4 {rsp_data[26] rsp_data[40] rsp_data[154] rsp_data[182] rsp_data[210]}
  2118.5 {rsp_data[86] rsp_data[118] rsp_data[173] rsp_data[180] rsp_data[181] rsp_data[214]}
  2118.6 {rsp_data[15] rsp_data[143]}
  2118.7 {rsp_data[13] rsp_data[16] rsp_data[19] rsp_data[47] rsp_data[51] rsp_data[56] rsp_data[107] rsp_data[111] rsp_data[115] rsp_data[147] rsp_data[175] rsp_data[208]}
  2118.8 {rsp_data[10] rsp_data[54] rsp_data[74] rsp_data[79] rsp_data[83] rsp_data[141] rsp_data[168] rsp_data[202] rsp_data[207]}
  2118.9 {rsp_data[80] rsp_data[103] rsp_data[112] rsp_data[144]}
  2119.0 {rsp_data[28] rsp_data[43] rsp_data[156] rsp_data[170] rsp_data[179] rsp_data[184] rsp_data[211]}
  2119.1 {rsp_data[92] rsp_data[220]}
  2119.2 {rsp_data[29] rsp_data[61]}
  2119.5 {rsp_data[93] rsp_data[125] rsp_data[155]}
  2119.8 {rsp_data[150]}
  2120.0 {rsp_data[240]}
  2120.5 {rsp_data[9] rsp_data[73]}
  2120.8 {rsp_data[138]}
  2120.9 {rsp_data[193]}
  2121.3 {rsp2_data[4] rsp2_data[68] rsp2_data[162] rsp_data[187]}
  2121.6 {rsp2_data[22] rsp2_data[34] rsp2_data[38] rsp2_data[39] rsp2_data[53] rsp2_data[55] rsp2_data[98] rsp2_data[102] rsp2_data[105] rsp2_data[109] rsp2_data[117] rsp2_data[119] rsp2_data[149] rsp2_data[166] rsp2_data[167] rsp2_data[169] rsp2_data[174] rsp2_data[183] rsp2_data[187] rsp_data[38] rsp_data[53] rsp_data[55] rsp_data[102] rsp_data[109] rsp_data[119] rsp_data[174] rsp_data[183]}
  2121.7 {rsp2_data[23] rsp2_data[45] rsp2_data[87] rsp2_data[137] rsp2_data[151] rsp2_data[161] rsp2_data[201] rsp2_data[215] rsp_data[34] rsp_data[45] rsp_data[117] rsp_data[238] rsp_data[247]}
  2121.8 {rsp2_data[226] rsp_data[32] rsp_data[59] rsp_data[97] rsp_data[123] rsp_data[167] rsp_data[176] rsp_data[233] rsp_data[251]}
  2121.9 {rsp2_data[97] rsp_data[39] rsp_data[96]}
  2122.0 {rsp2_data[32] rsp2_data[96] rsp2_data[160] rsp_data[129]}
  2122.1 {rsp2_data[225] rsp2_data[230] rsp2_data[238] rsp2_data[247] rsp2_data[251] rsp_data[22] rsp_data[98] rsp_data[166] rsp_data[230]}
  2122.2 {rsp_data[160] rsp_data[224] rsp_data[225]}
  2122.4 {rsp_data[48]}
  2122.5 {rsp_data[161] rsp_data[249]}
  2122.8 {rsp2_data[224]}
  2123.2 {rsp_data[88]}
  2123.3 {rsp_data[41] rsp_data[216]}
  2123.4 {rsp_data[152]}
  2123.8 {rsp_data[72]}
  2124.1 {rsp_data[8] rsp_data[57] rsp_data[121]}
  2124.4 {rsp_data[185]}
  2124.5 {rsp2_data[21]}
  2124.7 {rsp2_data[136]}
  2125.5 {rsp2_data[188]}
  2126.0 {rsp2_data[252]}
  2126.2 {rsp_data[94] rsp_data[169]}
  2126.3 {rsp_data[105]}
  2127.7 {rsp_data[200]}
  2127.9 {rsp_data[213]}
  2128.9 {rsp_data[136]}
  2130.5 {rsp_data[149]}
  2132.2 {rsp2_data[140]}
  2135.1 {rsp2_data[1] rsp2_data[8] rsp2_data[65] rsp2_data[72] rsp2_data[200] rsp_data[101]}
  2135.4 {rsp2_data[33]}
  2135.5 {rsp_data[37] rsp_data[229]}
  2135.6 {rsp2_data[9] rsp2_data[73]}
  2136.3 {rsp_data[71] rsp_data[165]}
  2136.4 {rsp_data[36] rsp_data[100] rsp_data[164] rsp_data[228]}
  2136.8 {rsp_data[199]}
  2136.9 {rsp_data[81] rsp_data[209]}
  2137.0 {rsp2_data[3] rsp_data[7]}
  2137.1 {rsp_data[17] rsp_data[135] rsp_data[145]}
  2139.9 {rsp_data[222]}
  2142.6 {rsp_data[254]}
  2143.5 {rsp_data[126]}
  2146.1 {rsp_data[87] rsp_data[215]}
  2146.3 {rsp_data[151]}
  2146.4 {rsp_data[23]}
  2150.7 {rsp2_data[12] rsp2_data[20] rsp2_data[30] rsp2_data[41] rsp2_data[62] rsp2_data[75] rsp2_data[76] rsp2_data[84] rsp2_data[148] rsp2_data[156] rsp2_data[189] rsp2_data[190] rsp2_data[212] rsp2_data[220] rsp2_data[233] rsp2_data[236] rsp2_data[253]}
  2153.8 {rsp2_data[204]}
  2155.2 {rsp2_data[66] rsp2_data[85] rsp2_data[133] rsp2_data[197]}
  2156.1 {rsp2_data[132]}
  2156.6 {rsp_data[62]}
  2158.7 {rsp_data[157] rsp_data[221]}
  2160.1 {rsp_data[158]}
  2161.1 {rsp2_data[2]}
  2161.5 {rsp_data[44] rsp_data[108]}
  2161.6 {rsp_data[1]}
  2161.9 {rsp_data[24]}
  2162.1 {rsp_data[65]}
  2162.4 {rsp_data[33]}
  2163.5 {rsp2_data[60] rsp2_data[124] rsp2_data[127]}
  2164.1 {rsp_data[172]}
  2168.2 {rsp_data[30]}
  2171.3 {rsp_data[20] rsp_data[84] rsp_data[148] rsp_data[212]}
  2171.8 {rsp_data[128] rsp_data[192]}
  2173.1 {rsp2_data[63]}
  2173.6 {rsp2_data[195]}
  2173.7 {rsp2_data[64] rsp2_data[131]}
  2176.2 {rsp2_data[24]}
  2177.8 {rsp_data[139] rsp_data[203]}
  2182.4 {rsp_data[188] rsp_data[252]}
  2185.7 {rsp2_data[126] rsp2_data[254]}
  2187.8 {rsp2_data[191] rsp2_data[255]}
  2188.3 {rsp_data[12]}
  2188.5 {rsp_data[76]}
  2188.7 {rsp_data[236]}
  2189.2 {rsp_data[190]}
  2189.4 {rsp_data[253]}
  2189.8 {rsp2_data[44] rsp2_data[108] rsp2_data[222]}
  2189.9 {rsp_data[196]}
  2190.5 {rsp_data[130] rsp_data[194]}
  2190.6 {rsp_data[189]}
  2191.3 {rsp2_data[94]}
  2194.5 {rsp_data[11]}
  2194.7 {rsp2_data[6] rsp2_data[134]}
  2195.0 {rsp_data[75]}
  2195.5 {rsp_data[67]}
  2196.6 {rsp_data[162] rsp_data[226]}
  2197.0 {rsp_data[5] rsp_data[69]}
  2199.9 {rsp_data[68]}
  2200.2 {rsp_data[4]}
  2203.7 {rsp_data[137]}
  2204.0 {rsp_data[21]}
  2204.8 {rsp_data[201]}
  2211.5 {rsp_data[140]}
  2213.3 {rsp_data[2]}
  2214.5 {rsp2_data[31] rsp2_data[56] rsp2_data[120] rsp2_data[184] rsp2_data[246] rsp2_data[248]}
  2216.1 {rsp_data[3]}
  2218.0 {rsp_data[204]}
  2220.2 {rsp2_data[14] rsp2_data[16] rsp2_data[18]}
  2220.4 {rsp2_data[17] rsp2_data[35] rsp2_data[40] rsp2_data[42] rsp2_data[46] rsp2_data[48] rsp2_data[49] rsp2_data[50] rsp2_data[52] rsp2_data[74] rsp2_data[78] rsp2_data[80] rsp2_data[81] rsp2_data[82] rsp2_data[99] rsp2_data[103] rsp2_data[104] rsp2_data[106] rsp2_data[110] rsp2_data[112] rsp2_data[113] rsp2_data[114] rsp2_data[116] rsp2_data[142] rsp2_data[144] rsp2_data[145] rsp2_data[146] rsp2_data[163] rsp2_data[168] rsp2_data[170] rsp2_data[171] rsp2_data[176] rsp2_data[177] rsp2_data[178] rsp2_data[180] rsp2_data[181] rsp2_data[206] rsp2_data[208] rsp2_data[209] rsp2_data[210] rsp2_data[213] rsp2_data[227] rsp2_data[231] rsp2_data[232] rsp2_data[234] rsp2_data[235] rsp2_data[240] rsp2_data[241] rsp2_data[242] rsp2_data[243] rsp2_data[244] rsp2_data[245]}
  2222.1 {rsp2_data[10] rsp2_data[70] rsp2_data[138] rsp2_data[198] rsp2_data[202]}
  2234.2 {rsp_data[60] rsp_data[124] rsp_data[127]}
  2234.5 {rsp_data[132]}
  2235.3 {rsp2_data[158]}
  2239.9 {rsp2_data[58] rsp2_data[59] rsp2_data[95] rsp2_data[122] rsp2_data[123] rsp2_data[159] rsp2_data[186] rsp2_data[223] rsp2_data[250]}
  2240.6 {rsp2_data[27] rsp2_data[28] rsp2_data[29] rsp2_data[54] rsp2_data[57] rsp2_data[61] rsp2_data[90] rsp2_data[91] rsp2_data[92] rsp2_data[93] rsp2_data[118] rsp2_data[121] rsp2_data[125] rsp2_data[155] rsp2_data[157] rsp2_data[182] rsp2_data[185] rsp2_data[219] rsp2_data[221] rsp2_data[249]}
  2242.7 {rsp_data[63] rsp_data[191] rsp_data[255]}
  2245.3 {rsp2_data[0] rsp2_data[13] rsp2_data[15] rsp2_data[19]}
  2245.5 {rsp2_data[25] rsp2_data[26] rsp2_data[43] rsp2_data[47] rsp2_data[51] rsp2_data[77] rsp2_data[79] rsp2_data[83] rsp2_data[86] rsp2_data[88] rsp2_data[89] rsp2_data[107] rsp2_data[111] rsp2_data[115] rsp2_data[129] rsp2_data[141] rsp2_data[143] rsp2_data[147] rsp2_data[150] rsp2_data[152] rsp2_data[153] rsp2_data[154] rsp2_data[172] rsp2_data[173] rsp2_data[175] rsp2_data[179] rsp2_data[193] rsp2_data[205] rsp2_data[207] rsp2_data[211] rsp2_data[214] rsp2_data[216] rsp2_data[217] rsp2_data[218] rsp2_data[237] rsp2_data[239]}
  2249.7 {rsp_data[131] rsp_data[195]}
  2253.6 {rsp_data[197]}
  2253.8 {rsp_data[66] rsp_data[85] rsp_data[133]}
  2257.3 {rsp_data[64]}
}

set unit_output_budgets(jl2_core_if) {
  207.9 {creq_amo[3]}
  208.6 {creq_amo[0] creq_amo[1]}
  211.4 {creq_amo[2]}
  219.0 {creq_addr[1]}
  223.3 {creq_addr[0]}
  268.7 {creq_next_addr[1]}
  273.5 {creq_next_addr[0]}
  282.0 {creq_wstrb[20]}
  282.1 {creq_wstrb[22]}
  282.2 {creq_next_amo[3]}
  282.5 {creq_wstrb[16]}
  283.0 {creq_next_amo[0] creq_next_amo[1]}
  284.6 {creq_wstrb[12] creq_wstrb[14] creq_wstrb[28] creq_wstrb[30]}
  284.7 {creq_wstrb[13] creq_wstrb[29]}
  284.8 {creq_wstrb[19]}
  285.0 {creq_addr[2]}
  285.5 {creq_next_amo[2]}
  286.7 {creq_wstrb[21]}
  288.4 {creq_wstrb[4]}
  288.5 {creq_wstrb[8]}
  288.7 {creq_wstrb[24]}
  289.4 {creq_wstrb[9] creq_wstrb[25]}
  289.7 {creq_wstrb[6]}
  290.0 {creq_wstrb[17]}
  292.8 {creq_wstrb[5]}
  293.0 {creq_wstrb[10] creq_wstrb[26]}
  294.5 {creq_wstrb[11] creq_wstrb[27]}
  294.9 {creq_wstrb[18]}
  295.3 {creq_addr[3]}
  296.7 {creq_addr[4]}
  300.1 {creq_wstrb[3] creq_wstrb[7] creq_wstrb[15] creq_wstrb[23] creq_wstrb[31]}
  302.2 {creq_wstrb[0] creq_wstrb[1] creq_wstrb[2]}
  313.7 {creq_next_wstrb[19]}
  322.2 {creq_id[0]}
  322.4 {creq_id[1] creq_id[2] creq_id[3] creq_id[4] creq_id[5]}
  329.4 {creq_next_wstrb[20]}
  329.5 {creq_next_wstrb[22]}
  329.6 {creq_next_wstrb[13] creq_next_wstrb[29]}
  329.7 {creq_next_wstrb[21]}
  329.8 {creq_next_wstrb[12] creq_next_wstrb[28]}
  329.9 {creq_next_wstrb[14] creq_next_wstrb[16] creq_next_wstrb[30]}
  332.7 {creq_next_wstrb[8] creq_next_wstrb[24]}
  333.1 {creq_next_wstrb[9] creq_next_wstrb[25]}
  334.9 {creq_next_wstrb[0] creq_next_wstrb[1] creq_next_wstrb[2]}
  336.4 {creq_next_wstrb[4]}
  337.9 {creq_next_wstrb[6]}
  338.3 {creq_next_wstrb[17] creq_next_wstrb[18]}
  341.3 {creq_next_wstrb[5]}
  341.6 {creq_next_wstrb[10] creq_next_wstrb[26]}
  343.2 {creq_next_wstrb[11] creq_next_wstrb[27]}
  346.8 {creq_next_wstrb[3] creq_next_wstrb[7] creq_next_wstrb[15] creq_next_wstrb[23] creq_next_wstrb[31]}
  347.7 {creq_wdata[*]}
  349.1 {creq_next_addr[2]}
  361.4 {creq_next_addr[3]}
  363.0 {creq_next_addr[4]}
  390.2 {creq_next_id[5]}
  390.5 {creq_next_id[0] creq_next_id[1] creq_next_id[2] creq_next_id[3] creq_next_id[4]}
  391.4 {creq_addr[5]}
  414.6 {creq_next_wdata[*]}
  455.7 {creq_next_addr[5]}
  532.0 {creq_addr[11]}
  538.2 {creq_addr[46]}
  539.8 {creq_addr[34]}
  589.1 {creq_next_addr[11]}
  595.0 {creq_next_addr[46]}
  596.3 {creq_next_addr[34]}
  647.4 {creq_addr[19]}
  651.7 {creq_addr[38]}
  654.4 {creq_addr[23]}
  656.7 {creq_addr[45]}
  698.5 {creq_next_addr[19]}
  702.8 {creq_next_addr[38]}
  705.3 {creq_next_addr[23]}
  707.4 {creq_next_addr[45]}
  707.9 {creq_addr[25]}
  712.0 {creq_addr[7]}
  712.2 {creq_addr[29]}
  713.7 {creq_addr[8]}
  713.9 {creq_addr[47]}
  714.1 {creq_addr[32]}
  714.7 {creq_addr[6]}
  715.4 {creq_addr[37]}
  716.1 {creq_addr[15]}
  717.0 {creq_addr[28] creq_addr[41]}
  717.1 {creq_addr[31]}
  717.8 {creq_addr[18]}
  719.2 {creq_addr[13]}
  719.7 {creq_addr[12]}
  720.0 {creq_addr[33]}
  720.5 {creq_addr[10]}
  721.7 {creq_addr[36]}
  726.2 {creq_addr[42]}
  756.3 {creq_next_addr[25]}
  760.0 {creq_next_addr[7]}
  760.4 {creq_next_addr[29]}
  761.8 {creq_next_addr[8]}
  762.0 {creq_next_addr[47]}
  762.1 {creq_next_addr[32]}
  762.8 {creq_next_addr[6]}
  763.4 {creq_next_addr[37]}
  763.9 {creq_next_addr[15]}
  764.9 {creq_next_addr[28] creq_next_addr[41]}
  765.1 {creq_next_addr[31]}
  765.7 {creq_next_addr[18]}
  767.0 {creq_next_addr[13]}
  767.5 {creq_next_addr[12]}
  767.6 {creq_next_addr[33]}
  768.1 {creq_next_addr[10]}
  769.2 {creq_next_addr[36]}
  770.1 {creq_addr[20]}
  773.2 {creq_addr[35]}
  773.7 {creq_next_addr[42]}
  774.5 {creq_addr[22]}
  775.4 {creq_addr[14]}
  776.2 {creq_addr[39]}
  776.6 {creq_addr[26]}
  778.0 {creq_addr[27]}
  778.3 {creq_addr[21]}
  779.3 {creq_addr[44]}
  779.8 {creq_addr[17]}
  780.7 {creq_addr[16]}
  780.9 {creq_addr[24]}
  781.0 {creq_addr[9]}
  781.5 {creq_addr[40]}
  781.8 {creq_addr[30]}
  782.6 {creq_addr[43]}
  811.2 {creq_valid}
  815.6 {creq_next_addr[20]}
  818.4 {creq_next_addr[35]}
  819.6 {creq_next_addr[22]}
  820.5 {creq_next_addr[14]}
  821.4 {creq_next_addr[39]}
  821.7 {creq_next_addr[26]}
  823.1 {creq_next_addr[27]}
  823.4 {creq_next_addr[21]}
  824.2 {creq_next_addr[44]}
  824.6 {creq_next_addr[17]}
  825.5 {creq_next_addr[16]}
  825.7 {creq_next_addr[24]}
  826.0 {creq_next_addr[9]}
  826.4 {creq_next_addr[40]}
  826.6 {creq_next_addr[30]}
  827.5 {creq_next_addr[43]}
  831.4 {creq_next_valid}
  1174.2 {creq_op[2]}
  1177.1 {creq_op[1]}
  1180.0 {creq_op[0]}
  1202.3 {creq_next_op[2]}
  1205.3 {creq_next_op[1]}
  1208.1 {creq_next_op[0]}
  1232.6 {creq_size[0]}
  1239.4 {creq_op[3]}
  1257.4 {creq_size[1]}
  1259.4 {creq_next_size[0]}
  1265.2 {creq_size[2]}
  1265.9 {creq_next_op[3]}
  1271.1 {creq_next_size[1]}
  1278.5 {creq_next_size[2]}
  2296.2 {fence_wait}
  2440.9 {iq_mark}
  2531.6 {outstanding[2]}
  2534.2 {outstanding[0]}
  2544.8 {rsp_free[4]}
  2545.1 {outstanding[1]}
  2546.2 {outstanding[3]}
  2547.3 {outstanding[4]}
  2555.3 {rsp_free[1]}
  2556.0 {outstanding[5]}
  2557.0 {rsp_free[2]}
  2557.5 {rsp_free[3]}
}

set unit_input_budgets(jl2_req_pipe) {
  194.1 {mshr_inst_idx[1]}
  200.6 {mshr_inst_idx[3] mshr_retire_idx[0] mshr_retire_idx[2]}
  203.7 {vb_line_flat[17] vb_line_flat[28] vb_line_flat[33] vb_line_flat[37] vb_line_flat[41] vb_line_flat[55] vb_line_flat[59] vb_line_flat[60] vb_line_flat[63] vb_line_flat[68] vb_line_flat[76] vb_line_flat[77] vb_line_flat[177] vb_line_flat[187] vb_line_flat[193] vb_line_flat[197] vb_line_flat[204] vb_line_flat[206] vb_line_flat[207] vb_line_flat[218] vb_line_flat[220] vb_line_flat[225] vb_line_flat[226] vb_line_flat[227] vb_line_flat[229] vb_line_flat[230] vb_line_flat[233] vb_line_flat[235] vb_line_flat[239] vb_line_flat[243] vb_line_flat[245] vb_line_flat[247] vb_line_flat[250] vb_line_flat[251] vb_line_flat[284]}
  203.8 {vb_line_flat[7] vb_line_flat[8] vb_line_flat[9] vb_line_flat[10] vb_line_flat[12] vb_line_flat[13] vb_line_flat[14] vb_line_flat[16] vb_line_flat[18] vb_line_flat[19] vb_line_flat[21] vb_line_flat[23] vb_line_flat[24] vb_line_flat[26] vb_line_flat[27] vb_line_flat[29] vb_line_flat[30] vb_line_flat[31] vb_line_flat[32] vb_line_flat[34] vb_line_flat[35] vb_line_flat[36] vb_line_flat[38] vb_line_flat[39] vb_line_flat[40] vb_line_flat[49] vb_line_flat[51] vb_line_flat[52] vb_line_flat[54] vb_line_flat[56] vb_line_flat[58] vb_line_flat[61] vb_line_flat[64] vb_line_flat[65] vb_line_flat[66] vb_line_flat[67] vb_line_flat[69] vb_line_flat[70] vb_line_flat[71] vb_line_flat[72] vb_line_flat[74] vb_line_flat[75] vb_line_flat[82] vb_line_flat[83] vb_line_flat[175] vb_line_flat[176] vb_line_flat[178] vb_line_flat[180] vb_line_flat[186] vb_line_flat[188] vb_line_flat[192] vb_line_flat[194] vb_line_flat[195] vb_line_flat[196] vb_line_flat[198] vb_line_flat[199] vb_line_flat[201] vb_line_flat[202] vb_line_flat[208]}
  203.9 {vb_line_flat[20] vb_line_flat[62]}
  204.0 {vb_line_flat[11] vb_line_flat[15] vb_line_flat[22] vb_line_flat[57] vb_line_flat[80] vb_line_flat[203]}
  204.8 {vb_line_flat[181]}
  204.9 {vb_line_flat[42] vb_line_flat[43] vb_line_flat[46] vb_line_flat[47] vb_line_flat[48] vb_line_flat[53] vb_line_flat[183] vb_line_flat[185] vb_line_flat[191] vb_line_flat[205] vb_line_flat[209] vb_line_flat[210] vb_line_flat[211] vb_line_flat[212] vb_line_flat[213] vb_line_flat[215]}
  205.0 {vb_line_flat[170] vb_line_flat[172] vb_line_flat[174]}
  205.1 {vb_line_flat[0] vb_line_flat[1] vb_line_flat[2] vb_line_flat[4] vb_line_flat[5] vb_line_flat[6] vb_line_flat[45] vb_line_flat[169] vb_line_flat[171]}
  205.2 {vb_line_flat[81]}
  205.3 {vb_line_flat[3]}
  205.4 {mshr_retire_idx[1] vb_line_flat[118] vb_line_flat[182] vb_line_flat[184] vb_line_flat[189] vb_line_flat[219]}
  205.8 {vb_line_flat[145] vb_line_flat[152] vb_line_flat[262] vb_line_flat[269] vb_line_flat[271] vb_line_flat[275] vb_line_flat[277] vb_line_flat[280] vb_line_flat[288] vb_line_flat[320] vb_line_flat[328]}
  205.9 {vb_line_flat[73] vb_line_flat[79] vb_line_flat[92] vb_line_flat[93] vb_line_flat[94] vb_line_flat[98] vb_line_flat[99] vb_line_flat[104] vb_line_flat[107] vb_line_flat[109] vb_line_flat[110] vb_line_flat[111] vb_line_flat[115] vb_line_flat[133] vb_line_flat[135] vb_line_flat[136] vb_line_flat[138] vb_line_flat[144] vb_line_flat[146] vb_line_flat[150] vb_line_flat[151] vb_line_flat[153] vb_line_flat[156] vb_line_flat[162] vb_line_flat[164] vb_line_flat[200] vb_line_flat[217] vb_line_flat[221] vb_line_flat[222] vb_line_flat[223] vb_line_flat[224] vb_line_flat[228] vb_line_flat[231] vb_line_flat[234] vb_line_flat[236] vb_line_flat[237] vb_line_flat[240] vb_line_flat[241] vb_line_flat[246] vb_line_flat[248] vb_line_flat[249] vb_line_flat[259] vb_line_flat[260] vb_line_flat[263] vb_line_flat[264] vb_line_flat[267] vb_line_flat[272] vb_line_flat[273] vb_line_flat[276] vb_line_flat[278] vb_line_flat[281] vb_line_flat[283] vb_line_flat[285] vb_line_flat[289] vb_line_flat[290] vb_line_flat[293] vb_line_flat[301] vb_line_flat[304] vb_line_flat[305] vb_line_flat[306] vb_line_flat[307] vb_line_flat[308] vb_line_flat[309] vb_line_flat[310] vb_line_flat[312] vb_line_flat[314] vb_line_flat[315] vb_line_flat[316] vb_line_flat[317] vb_line_flat[318] vb_line_flat[319] vb_line_flat[321] vb_line_flat[323] vb_line_flat[324] vb_line_flat[325] vb_line_flat[326] vb_line_flat[327] vb_line_flat[329] vb_line_flat[331] vb_line_flat[332] vb_line_flat[334]}
  206.0 {vb_line_flat[96] vb_line_flat[161] vb_line_flat[168] vb_line_flat[173] vb_line_flat[279] vb_line_flat[302] vb_line_flat[303] vb_line_flat[311] vb_line_flat[313] vb_line_flat[330]}
  206.2 {vb_line_flat[232]}
  206.3 {vb_line_flat[78] vb_line_flat[242]}
  206.4 {vb_line_flat[25]}
  206.5 {vb_line_flat[190]}
  206.7 {mshr_inst_idx[0] mshr_retire_valid vb_line_flat[139] vb_line_flat[148]}
  206.8 {vb_line_flat[44] vb_line_flat[127] vb_line_flat[129] vb_line_flat[163] vb_line_flat[167] vb_line_flat[214] vb_line_flat[252] vb_line_flat[253] vb_line_flat[254] vb_line_flat[255] vb_line_flat[256] vb_line_flat[257] vb_line_flat[292] vb_line_flat[294] vb_line_flat[295] vb_line_flat[296] vb_line_flat[297] vb_line_flat[299] vb_line_flat[300]}
  206.9 {vb_line_flat[266]}
  207.0 {vb_line_flat[84] vb_line_flat[103] vb_line_flat[140] vb_line_flat[216] vb_line_flat[282] vb_line_flat[298]}
  207.1 {vb_line_flat[50] vb_line_flat[85] vb_line_flat[86]}
  207.2 {vb_line_flat[122]}
  207.4 {vb_line_flat[179]}
  207.5 {vb_line_flat[88]}
  207.6 {mshr_retire_idx[3] vb_line_flat[159] vb_line_flat[238] vb_line_flat[261] vb_line_flat[274]}
  207.7 {vb_line_flat[101] vb_line_flat[121] vb_line_flat[123] vb_line_flat[124] vb_line_flat[134] vb_line_flat[155] vb_line_flat[158] vb_line_flat[165] vb_line_flat[244]}
  207.8 {vb_line_flat[91] vb_line_flat[95] vb_line_flat[100] vb_line_flat[105] vb_line_flat[106] vb_line_flat[108] vb_line_flat[112] vb_line_flat[113] vb_line_flat[116] vb_line_flat[119] vb_line_flat[125] vb_line_flat[141]}
  207.9 {vb_line_flat[166]}
  208.0 {vb_line_flat[286] vb_line_flat[322]}
  208.1 {vb_line_flat[333]}
  208.3 {mshr_inst_idx[2] vb_line_flat[120]}
  208.5 {vb_line_flat[143]}
  208.6 {vb_line_flat[130] vb_line_flat[132] vb_line_flat[149]}
  208.7 {vb_line_flat[89] vb_line_flat[142] vb_line_flat[147] vb_line_flat[268]}
  208.8 {vb_line_flat[87] vb_line_flat[154] vb_line_flat[157] vb_line_flat[265]}
  209.0 {vb_line_flat[90]}
  209.1 {vb_line_flat[270]}
  209.2 {vb_line_flat[335]}
  209.3 {vb_line_flat[287]}
  209.5 {vb_line_flat[126] vb_line_flat[131]}
  209.7 {vb_line_flat[258]}
  209.8 {vb_line_flat[114]}
  210.0 {vb_line_flat[117] vb_line_flat[291]}
  210.2 {vb_line_flat[97] vb_line_flat[160]}
  210.3 {vb_line_flat[102] vb_line_flat[128]}
  211.1 {vb_line_flat[137]}
  212.2 {dc_wb_hold}
  220.5 {core_rsp_free[3]}
  221.0 {core_rsp_free[2]}
  222.7 {core_rsp_free[1]}
  222.9 {iq_line_flat[236]}
  223.2 {iq_line_flat[223] iq_line_flat[240]}
  223.5 {iq_line_flat[248]}
  223.6 {iq_line_flat[73]}
  223.7 {iq_valid_vec[6]}
  224.0 {iq_line_flat[244]}
  224.1 {iq_line_flat[217]}
  224.2 {iq_line_flat[218]}
  224.4 {iq_line_flat[235]}
  224.5 {iq_line_flat[222]}
  224.7 {iq_line_flat[215]}
  224.9 {iq_line_flat[234]}
  225.7 {iq_line_flat[225]}
  227.5 {iq_valid_vec[1]}
  227.7 {vb_free_vec[4]}
  228.0 {iq_valid_vec[2]}
  229.0 {iq_line_flat[228]}
  229.8 {iq_valid_vec[5]}
  230.0 {iq_valid_vec[0]}
  232.0 {iq_line_flat[249]}
  233.2 {core_rsp_free[4]}
  233.4 {iq_valid_vec[4]}
  234.9 {iq_valid_vec[7]}
  239.0 {iq_valid_vec[3]}
  243.5 {mshr_free_vec[0]}
  244.2 {iq_line_flat[254] iq_line_flat[287]}
  244.3 {iq_line_flat[271]}
  244.4 {iq_line_flat[2]}
  244.5 {iq_line_flat[260] iq_line_flat[265]}
  244.6 {iq_line_flat[259] iq_line_flat[285]}
  244.8 {iq_line_flat[289]}
  245.0 {iq_line_flat[264]}
  245.3 {iq_line_flat[273]}
  245.4 {iq_line_flat[82]}
  245.5 {iq_line_flat[108]}
  245.6 {iq_line_flat[78]}
  245.7 {iq_line_flat[214] iq_line_flat[279]}
  245.8 {iq_line_flat[46] iq_line_flat[69]}
  245.9 {iq_line_flat[5] iq_line_flat[269]}
  246.0 {iq_line_flat[7] iq_line_flat[116]}
  246.1 {iq_line_flat[36] iq_line_flat[121] iq_line_flat[124]}
  246.3 {iq_line_flat[32] iq_line_flat[84] iq_line_flat[85] iq_line_flat[107] iq_line_flat[113]}
  246.4 {iq_line_flat[81] iq_line_flat[93] iq_line_flat[99] iq_line_flat[247] iq_line_flat[256] iq_line_flat[286]}
  246.6 {iq_line_flat[74]}
  246.7 {iq_line_flat[0] iq_line_flat[25]}
  246.8 {iq_line_flat[53] iq_line_flat[68]}
  246.9 {iq_line_flat[15]}
  247.0 {iq_line_flat[17]}
  247.2 {iq_line_flat[13] iq_line_flat[22] iq_line_flat[67] iq_line_flat[216]}
  247.3 {iq_line_flat[111]}
  247.4 {iq_line_flat[114] iq_line_flat[226]}
  247.6 {iq_line_flat[20] iq_line_flat[66] iq_line_flat[102]}
  247.7 {iq_line_flat[92]}
  247.8 {iq_line_flat[238]}
  248.1 {iq_line_flat[230] iq_line_flat[242] iq_line_flat[276]}
  248.2 {iq_line_flat[83]}
  248.3 {iq_line_flat[160] iq_line_flat[282]}
  248.4 {iq_line_flat[65] iq_line_flat[86] iq_line_flat[98]}
  248.5 {iq_line_flat[71] iq_line_flat[134] iq_line_flat[278]}
  248.6 {iq_line_flat[75] iq_line_flat[95] iq_line_flat[103] iq_line_flat[284] iq_line_flat[292]}
  248.7 {iq_line_flat[119] iq_line_flat[231] iq_line_flat[255]}
  248.9 {iq_line_flat[79] iq_line_flat[133] iq_line_flat[165] iq_line_flat[291]}
  249.0 {iq_line_flat[253] iq_line_flat[277] iq_line_flat[290]}
  249.1 {iq_line_flat[261] iq_line_flat[266]}
  249.2 {iq_line_flat[23] iq_line_flat[132] iq_line_flat[143] iq_line_flat[272] iq_line_flat[274]}
  249.3 {iq_line_flat[153] iq_line_flat[191]}
  249.4 {iq_line_flat[54] iq_line_flat[109] iq_line_flat[122] iq_line_flat[149] iq_line_flat[246]}
  249.5 {iq_line_flat[49]}
  249.6 {iq_line_flat[52] iq_line_flat[193] iq_line_flat[280]}
  249.7 {iq_line_flat[130] iq_line_flat[159] iq_line_flat[176] iq_line_flat[227]}
  249.8 {iq_line_flat[44] iq_line_flat[56] iq_line_flat[60] iq_line_flat[91] iq_line_flat[125] iq_line_flat[175] iq_line_flat[263] iq_line_flat[267]}
  249.9 {iq_line_flat[28] iq_line_flat[31] iq_line_flat[96] iq_line_flat[97] iq_line_flat[207]}
  250.0 {iq_line_flat[43] iq_line_flat[72] iq_line_flat[88] iq_line_flat[177]}
  250.1 {iq_line_flat[37] iq_line_flat[40] iq_line_flat[77] iq_line_flat[154] iq_line_flat[178] iq_line_flat[213]}
  250.2 {iq_line_flat[50] iq_line_flat[115] iq_line_flat[127] iq_line_flat[257]}
  250.3 {iq_line_flat[4] iq_line_flat[27] iq_line_flat[87] iq_line_flat[94] iq_line_flat[151] iq_line_flat[188] iq_line_flat[252]}
  250.4 {iq_line_flat[62] iq_line_flat[118] iq_line_flat[171] iq_line_flat[192]}
  250.5 {iq_line_flat[48] iq_line_flat[55] iq_line_flat[221] iq_line_flat[299]}
  250.6 {iq_line_flat[167]}
  250.7 {iq_line_flat[3] iq_line_flat[19] iq_line_flat[33] iq_line_flat[41] iq_line_flat[47] iq_line_flat[89] iq_line_flat[117] iq_line_flat[131] iq_line_flat[157] iq_line_flat[283]}
  250.8 {iq_line_flat[76] iq_line_flat[101] iq_line_flat[211] iq_line_flat[219] iq_line_flat[241]}
  250.9 {iq_line_flat[1] iq_line_flat[42] iq_line_flat[80]}
  251.0 {iq_line_flat[39] iq_line_flat[70] iq_line_flat[281]}
  251.1 {iq_line_flat[64] iq_line_flat[147] iq_line_flat[161] iq_line_flat[210] iq_line_flat[293]}
  251.2 {iq_line_flat[112] iq_line_flat[120]}
  251.3 {iq_line_flat[196] iq_line_flat[319] iq_line_flat[325] iq_line_flat[333]}
  251.4 {iq_line_flat[30] iq_line_flat[204] iq_line_flat[301]}
  251.5 {iq_line_flat[9] iq_line_flat[135] iq_line_flat[145] iq_line_flat[156] iq_line_flat[275] iq_line_flat[306]}
  251.6 {iq_line_flat[18] iq_line_flat[24] iq_line_flat[186] iq_line_flat[251] iq_line_flat[295] iq_line_flat[313]}
  251.7 {iq_line_flat[10] iq_line_flat[21] iq_line_flat[199] iq_line_flat[212]}
  251.8 {iq_line_flat[126] iq_line_flat[202] iq_line_flat[239] iq_line_flat[303] iq_line_flat[317] iq_line_flat[318] iq_line_flat[331]}
  251.9 {iq_line_flat[59] iq_line_flat[139] iq_line_flat[158] iq_line_flat[310] iq_line_flat[330]}
  252.0 {iq_line_flat[51] iq_line_flat[297] iq_line_flat[308] iq_line_flat[324]}
  252.1 {iq_line_flat[268] iq_line_flat[320] iq_line_flat[332]}
  252.2 {iq_line_flat[323]}
  252.3 {iq_line_flat[129]}
  252.4 {iq_line_flat[58]}
  252.5 {iq_line_flat[148]}
  252.6 {iq_line_flat[16] iq_line_flat[142] iq_line_flat[170] iq_line_flat[326]}
  252.8 {iq_line_flat[45] iq_line_flat[57] iq_line_flat[63] iq_line_flat[90] iq_line_flat[208] iq_line_flat[305]}
  252.9 {iq_line_flat[141] iq_line_flat[155] iq_line_flat[237]}
  253.0 {iq_line_flat[11] iq_line_flat[169]}
  253.1 {iq_line_flat[110] iq_line_flat[243]}
  253.2 {iq_line_flat[174]}
  253.3 {iq_line_flat[138] iq_line_flat[146] iq_line_flat[182] iq_line_flat[307]}
  253.5 {iq_line_flat[104] iq_line_flat[190]}
  253.6 {iq_line_flat[61] iq_line_flat[136]}
  253.7 {iq_line_flat[172]}
  253.8 {iq_line_flat[123] iq_line_flat[128]}
  253.9 {iq_line_flat[180]}
  254.1 {iq_line_flat[100] iq_line_flat[197]}
  254.2 {iq_line_flat[137] iq_line_flat[201]}
  254.3 {iq_line_flat[150]}
  254.5 {iq_line_flat[168] iq_line_flat[187] iq_line_flat[198]}
  254.7 {iq_line_flat[262]}
  254.8 {iq_line_flat[270] iq_line_flat[288]}
  254.9 {iq_line_flat[140] iq_line_flat[179] iq_line_flat[296]}
  255.0 {iq_line_flat[328]}
  255.1 {iq_line_flat[8] iq_line_flat[300]}
  255.2 {iq_line_flat[105] iq_line_flat[106]}
  255.3 {iq_line_flat[26]}
  255.4 {iq_line_flat[224] iq_line_flat[309]}
  255.6 {iq_line_flat[194] iq_line_flat[245] iq_line_flat[294] iq_line_flat[304]}
  255.7 {iq_line_flat[6] iq_line_flat[35] iq_line_flat[220]}
  255.9 {iq_line_flat[181] iq_line_flat[322] iq_line_flat[327]}
  256.2 {iq_line_flat[164] iq_line_flat[209]}
  256.3 {iq_line_flat[206] iq_line_flat[250]}
  256.6 {iq_line_flat[302]}
  256.7 {iq_line_flat[166] iq_line_flat[232]}
  256.8 {iq_line_flat[12] iq_line_flat[185] iq_line_flat[316]}
  256.9 {iq_line_flat[29] iq_line_flat[229] iq_line_flat[233]}
  257.0 {iq_line_flat[14] iq_line_flat[311]}
  257.2 {iq_line_flat[329]}
  257.3 {iq_line_flat[195] iq_line_flat[203]}
  257.4 {iq_line_flat[334]}
  257.6 {iq_line_flat[298]}
  257.8 {iq_line_flat[315]}
  257.9 {iq_line_flat[205]}
  258.2 {iq_line_flat[184] iq_line_flat[189]}
  258.8 {iq_line_flat[200]}
  259.0 {iq_line_flat[34]}
  259.5 {iq_line_flat[163]}
  259.6 {iq_line_flat[321]}
  259.7 {iq_line_flat[144]}
  259.8 {iq_line_flat[38]}
  260.1 {iq_line_flat[162]}
  261.0 {iq_line_flat[312]}
  261.2 {iq_line_flat[183]}
  261.4 {iq_line_flat[152]}
  261.6 {iq_line_flat[173]}
  262.2 {iq_line_flat[314]}
  263.0 {iq_line_flat[258]}
  263.1 {iq_line_flat[335]}
  273.9 {mshr_free_vec[3]}
  277.2 {mshr_free_vec[4]}
  279.4 {mshr_free_vec[1]}
  284.2 {mshr_free_vec[2]}
  294.7 {mshr_free_vec[7]}
  302.8 {mshr_free_vec[11]}
  303.9 {vb_free_vec[7]}
  305.4 {mshr_free_vec[10]}
  314.2 {mshr_free_vec[14]}
  314.4 {vb_free_vec[0]}
  314.7 {vb_free_vec[6]}
  314.8 {mshr_free_vec[15]}
  314.9 {mshr_free_vec[6]}
  318.1 {mshr_drain_vec[6]}
  320.5 {mshr_drain_vec[5]}
  321.5 {vb_free_vec[5]}
  322.8 {mshr_drain_vec[0]}
  323.1 {vb_free_vec[2]}
  324.6 {vb_free_vec[3]}
  325.7 {vb_free_vec[1]}
  335.2 {mshr_drain_vec[2]}
  356.3 {mshr_drain_vec[9]}
  357.5 {mshr_drain_vec[8]}
  358.3 {mshr_drain_vec[14]}
  358.5 {mshr_free_vec[13]}
  363.1 {vb_free_idx[1]}
  363.9 {vb_free_idx[2]}
  366.6 {mshr_free_vec[8]}
  368.5 {mshr_drain_vec[1]}
  372.9 {vb_free_idx[0]}
  375.1 {mshr_drain_vec[11]}
  377.3 {mshr_drain_vec[7]}
  377.5 {mshr_drain_vec[12]}
  382.8 {mshr_drain_vec[4]}
  420.7 {mshr_drain_vec[3]}
  423.6 {vb_valid_vec[4]}
  437.9 {mshr_drain_vec[15]}
  439.0 {vb_valid_vec[7]}
  439.4 {vb_valid_vec[3]}
  440.4 {mshr_free_vec[12]}
  441.7 {mshr_free_vec[5]}
  453.2 {vb_valid_vec[0]}
  465.2 {mshr_drain_vec[10]}
  474.8 {mshr_drain_vec[13]}
  477.2 {vb_valid_vec[5]}
  491.3 {vb_valid_vec[1]}
  502.5 {vb_valid_vec[2]}
  516.5 {mshr_free_vec[9]}
  517.2 {vb_free_valid}
  525.1 {vb_valid_vec[6]}
  645.9 {tag_core_rd_row[94]}
  646.5 {tag_core_rd_row[83]}
  647.2 {tag_core_rd_row[100]}
  647.6 {tag_core_rd_row[91]}
  647.7 {tag_core_rd_row[97]}
  648.4 {tag_core_rd_row[95]}
  649.0 {tag_core_rd_row[96] tag_core_rd_row[106]}
  649.1 {tag_core_rd_row[50]}
  649.7 {tag_core_rd_row[59]}
  650.3 {tag_core_rd_row[82]}
  650.4 {tag_core_rd_row[104]}
  650.5 {tag_core_rd_row[58]}
  650.6 {tag_core_rd_row[102]}
  650.7 {tag_core_rd_row[5] tag_core_rd_row[107]}
  650.8 {tag_core_rd_row[70]}
  650.9 {tag_core_rd_row[54]}
  651.2 {tag_core_rd_row[11]}
  651.7 {tag_core_rd_row[56] tag_core_rd_row[98]}
  651.8 {tag_core_rd_row[113]}
  652.0 {tag_core_rd_row[111]}
  652.1 {tag_core_rd_row[105]}
  652.2 {tag_core_rd_row[23] tag_core_rd_row[61]}
  652.3 {tag_core_rd_row[21] tag_core_rd_row[63]}
  652.4 {tag_core_rd_row[35] tag_core_rd_row[101]}
  652.6 {tag_core_rd_row[52]}
  652.8 {mshr_inst_prim_op[1]}
  653.0 {mshr_inst_prim_op[0] tag_core_rd_row[126]}
  653.2 {tag_core_rd_row[26]}
  653.4 {tag_core_rd_row[92]}
  653.5 {mshr_inst_prim_op[3] tag_core_rd_row[74] tag_core_rd_row[85]}
  653.6 {tag_core_rd_row[42] tag_core_rd_row[103] tag_core_rd_row[119]}
  653.8 {tag_core_rd_row[28] tag_core_rd_row[37]}
  653.9 {tag_core_rd_row[64]}
  654.0 {tag_core_rd_row[75]}
  654.2 {tag_core_rd_row[22]}
  654.5 {tag_core_rd_row[134]}
  654.8 {tag_core_rd_row[128] tag_core_rd_row[139]}
  654.9 {tag_core_rd_row[45]}
  655.0 {tag_core_rd_row[33]}
  655.1 {tag_core_rd_row[30] tag_core_rd_row[69]}
  655.2 {tag_core_rd_row[84]}
  655.3 {tag_core_rd_row[67]}
  655.4 {mshr_inst_prim_op[2] tag_core_rd_row[27]}
  655.6 {tag_core_rd_row[4] tag_core_rd_row[57] tag_core_rd_row[147]}
  655.7 {tag_core_rd_row[79]}
  655.9 {tag_core_rd_row[99]}
  656.1 {tag_core_rd_row[144]}
  656.2 {tag_core_rd_row[138]}
  656.3 {tag_core_rd_row[65] tag_core_rd_row[112]}
  656.5 {tag_core_rd_row[20]}
  656.6 {tag_core_rd_row[73] tag_core_rd_row[133]}
  656.7 {tag_core_rd_row[6] tag_core_rd_row[68]}
  656.9 {tag_core_rd_row[13] tag_core_rd_row[55]}
  657.2 {tag_core_rd_row[14]}
  657.4 {tag_core_rd_row[109]}
  657.5 {tag_core_rd_row[130]}
  657.6 {tag_core_rd_row[142]}
  657.9 {tag_core_rd_row[3] tag_core_rd_row[132] tag_core_rd_row[136]}
  658.3 {tag_core_rd_row[12] tag_core_rd_row[29]}
  658.4 {tag_core_rd_row[18]}
  658.5 {tag_core_rd_row[48]}
  659.0 {tag_core_rd_row[131]}
  659.1 {tag_core_rd_row[120]}
  659.2 {tag_core_rd_row[88]}
  659.3 {tag_core_rd_row[44] tag_core_rd_row[137]}
  659.6 {tag_core_rd_row[47] tag_core_rd_row[140]}
  660.0 {tag_core_rd_row[15]}
  660.3 {tag_core_rd_row[146]}
  660.7 {tag_core_rd_row[122]}
  660.8 {tag_core_rd_row[72] tag_core_rd_row[145]}
  660.9 {tag_core_rd_row[31] tag_core_rd_row[150]}
  661.2 {tag_core_rd_row[36]}
  662.3 {tag_core_rd_row[32]}
  662.5 {tag_core_rd_row[62] tag_core_rd_row[135]}
  663.3 {tag_core_rd_row[141]}
  663.7 {tag_core_rd_row[123]}
  664.0 {tag_core_rd_row[34]}
  664.3 {tag_core_rd_row[10]}
  664.8 {tag_core_rd_row[121]}
  664.9 {tag_core_rd_row[110]}
  665.0 {tag_core_rd_row[9]}
  665.6 {tag_core_rd_row[86]}
  666.0 {tag_core_rd_row[127]}
  666.2 {tag_core_rd_row[7] tag_core_rd_row[46]}
  666.3 {tag_core_rd_row[148]}
  666.8 {tag_core_rd_row[90]}
  666.9 {tag_core_rd_row[49]}
  667.0 {tag_core_rd_row[125]}
  668.1 {tag_core_rd_row[41]}
  668.2 {tag_core_rd_row[129]}
  670.3 {tag_core_rd_row[38]}
  671.1 {tag_core_rd_row[39]}
  672.0 {tag_core_rd_row[40]}
  676.8 {tag_core_rd_row[76]}
  677.8 {tag_core_rd_row[77]}
  678.1 {tag_core_rd_row[78]}
  679.7 {tag_core_rd_row[80]}
  680.4 {tag_core_rd_row[116]}
  680.7 {tag_core_rd_row[115]}
  681.8 {tag_core_rd_row[87]}
  682.2 {tag_core_rd_row[43]}
  682.6 {tag_core_rd_row[81]}
  682.8 {tag_core_rd_row[60]}
  682.9 {tag_core_rd_row[108] tag_core_rd_row[114]}
  683.7 {tag_core_rd_row[1]}
  684.5 {tag_core_rd_row[25]}
  685.0 {tag_core_rd_row[8]}
  685.2 {tag_core_rd_row[2]}
  685.4 {tag_core_rd_row[0]}
  685.8 {tag_core_rd_row[71]}
  686.1 {tag_core_rd_row[51]}
  686.4 {mshr_inst_valid}
  686.6 {tag_core_rd_row[151]}
  686.9 {tag_core_rd_row[117]}
  687.1 {tag_core_rd_row[149]}
  687.2 {tag_core_rd_row[93] tag_core_rd_row[143]}
  687.6 {tag_core_rd_row[53]}
  687.7 {tag_core_rd_row[89]}
  687.9 {tag_core_rd_row[19]}
  688.2 {tag_core_rd_row[16] tag_core_rd_row[66]}
  690.0 {tag_core_rd_row[17]}
  690.5 {tag_core_rd_row[24]}
  692.1 {tag_core_rd_row[118]}
  692.6 {tag_core_rd_row[124]}
  714.7 {mshr_inst_prim_size64}
  733.5 {mshr_inst_prim_valid}
  818.8 {dc_rd_data1[209]}
  820.3 {dc_rd_data1[81]}
  820.8 {dc_rd_data1[145]}
  822.4 {dc_rd_data1[17]}
  825.0 {dc_rd_data1[101]}
  826.0 {dc_rd_data0[76]}
  826.4 {dc_rd_data1[204]}
  827.0 {dc_rd_data0[12] dc_rd_data0[236]}
  827.2 {dc_rd_data1[37]}
  827.8 {dc_rd_data0[172]}
  828.3 {dc_rd_data0[101]}
  829.8 {dc_rd_data0[209]}
  830.4 {dc_rd_data0[37]}
  831.0 {dc_rd_data0[255]}
  831.1 {dc_rd_data0[63]}
  831.6 {dc_rd_data0[81]}
  831.8 {dc_rd_data0[145]}
  832.4 {dc_rd_data0[191]}
  833.4 {dc_rd_data0[127]}
  833.5 {dc_rd_data0[17]}
  833.6 {dc_rd_data0[24]}
  833.7 {dc_rd_data1[162]}
  835.0 {dc_rd_data0[85] dc_rd_data1[199]}
  835.5 {dc_rd_data1[63] dc_rd_data1[226]}
  836.6 {dc_rd_data1[71]}
  836.7 {dc_rd_data1[191]}
  836.9 {dc_rd_data0[64]}
  837.1 {dc_rd_data1[135]}
  837.3 {dc_rd_data1[140] dc_rd_data1[172]}
  837.6 {dc_rd_data0[229] dc_rd_data1[255]}
  837.7 {dc_rd_data1[127] dc_rd_data1[229]}
  837.9 {dc_rd_data0[204]}
  838.2 {dc_rd_data0[199]}
  838.6 {dc_rd_data1[5] dc_rd_data1[7] dc_rd_data1[69] dc_rd_data1[197]}
  838.9 {dc_rd_data0[250] dc_rd_data1[215]}
  839.1 {dc_rd_data0[122]}
  839.5 {dc_rd_data1[133]}
  839.8 {dc_rd_data1[165]}
  840.1 {dc_rd_data0[71] dc_rd_data1[87]}
  840.2 {dc_rd_data0[135]}
  840.4 {dc_rd_data1[122]}
  840.8 {dc_rd_data1[250]}
  840.9 {dc_rd_data0[186] dc_rd_data0[251]}
  841.1 {dc_rd_data0[58] dc_rd_data1[151]}
  841.3 {dc_rd_data1[186]}
  841.5 {dc_rd_data1[58]}
  841.8 {dc_rd_data0[7]}
  842.4 {dc_rd_data1[23]}
  842.6 {dc_rd_data0[187] dc_rd_data1[167] dc_rd_data1[251]}
  842.8 {dc_rd_data0[215]}
  843.2 {dc_rd_data0[165]}
  843.4 {dc_rd_data1[187]}
  843.6 {dc_rd_data0[167]}
  843.9 {dc_rd_data0[5]}
  844.0 {dc_rd_data0[87] dc_rd_data0[140]}
  844.2 {dc_rd_data0[197]}
  844.4 {dc_rd_data0[39]}
  844.5 {dc_rd_data1[75]}
  844.6 {dc_rd_data1[39]}
  844.7 {dc_rd_data1[212]}
  845.1 {dc_rd_data0[108]}
  845.3 {dc_rd_data1[11]}
  845.7 {dc_rd_data0[133]}
  846.0 {dc_rd_data0[69]}
  846.3 {dc_rd_data1[84]}
  846.4 {dc_rd_data1[128]}
  846.6 {dc_rd_data1[148]}
  846.7 {dc_rd_data0[151]}
  846.8 {dc_rd_data1[192]}
  847.2 {dc_rd_data0[44] dc_rd_data1[108]}
  847.6 {dc_rd_data0[113]}
  847.7 {dc_rd_data0[2]}
  847.9 {dc_rd_data0[23]}
  848.1 {dc_rd_data1[44]}
  848.2 {dc_rd_data1[20]}
  848.4 {dc_rd_data0[34]}
  848.7 {dc_rd_data1[113]}
  848.9 {dc_rd_data0[124]}
  849.4 {dc_rd_data1[66]}
  849.5 {dc_rd_data1[49]}
  849.6 {dc_rd_data0[49]}
  849.9 {dc_rd_data1[34]}
  850.4 {dc_rd_data0[98]}
  850.7 {dc_rd_data1[98]}
  850.8 {dc_rd_data1[121]}
  850.9 {dc_rd_data0[247] dc_rd_data0[249]}
  851.1 {dc_rd_data0[60]}
  851.2 {dc_rd_data1[249]}
  851.3 {dc_rd_data0[119]}
  851.5 {dc_rd_data1[194]}
  851.6 {dc_rd_data0[218]}
  852.0 {dc_rd_data0[90]}
  852.2 {dc_rd_data1[130]}
  852.4 {dc_rd_data1[252]}
  852.6 {dc_rd_data1[57]}
  852.8 {dc_rd_data0[183] dc_rd_data1[185] dc_rd_data1[247]}
  853.2 {dc_rd_data0[106] dc_rd_data0[123]}
  853.3 {dc_rd_data0[55]}
  853.4 {dc_rd_data1[119]}
  853.6 {dc_rd_data0[154] dc_rd_data1[183] dc_rd_data1[216]}
  853.7 {dc_rd_data1[218]}
  853.8 {dc_rd_data1[152]}
  853.9 {dc_rd_data1[124]}
  854.1 {dc_rd_data0[26] dc_rd_data1[164]}
  854.2 {dc_rd_data0[121] dc_rd_data1[55] dc_rd_data1[88]}
  854.3 {dc_rd_data1[90]}
  854.6 {dc_rd_data1[154]}
  854.8 {dc_rd_data1[123]}
  854.9 {dc_rd_data1[106]}
  855.0 {dc_rd_data0[59] dc_rd_data1[26]}
  855.1 {dc_rd_data0[42]}
  855.2 {dc_rd_data0[217] dc_rd_data1[188]}
  855.5 {dc_rd_data0[89] dc_rd_data0[212] dc_rd_data1[100]}
  855.6 {dc_rd_data1[59]}
  855.7 {dc_rd_data1[42]}
  855.9 {dc_rd_data1[60]}
  856.2 {dc_rd_data1[228]}
  856.3 {dc_rd_data0[57]}
  856.4 {dc_rd_data0[185] dc_rd_data0[228]}
  856.5 {dc_rd_data1[217]}
  856.8 {dc_rd_data1[89] dc_rd_data1[224]}
  857.0 {dc_rd_data0[148] dc_rd_data1[160]}
  857.1 {dc_rd_data1[36]}
  857.2 {dc_rd_data0[84]}
  857.3 {dc_rd_data0[153] dc_rd_data0[162] dc_rd_data1[153]}
  857.4 {dc_rd_data0[102] dc_rd_data1[231]}
  857.5 {dc_rd_data0[25]}
  857.7 {dc_rd_data0[38] dc_rd_data0[216] dc_rd_data1[25]}
  857.8 {dc_rd_data0[190]}
  858.0 {dc_rd_data0[164]}
  858.4 {dc_rd_data0[160]}
  858.5 {dc_rd_data0[88] dc_rd_data0[152]}
  858.6 {dc_rd_data0[223]}
  858.7 {dc_rd_data0[20] dc_rd_data0[231] dc_rd_data1[139]}
  858.8 {dc_rd_data0[248]}
  858.9 {dc_rd_data0[95] dc_rd_data0[100] dc_rd_data0[252]}
  859.0 {dc_rd_data1[96]}
  859.1 {dc_rd_data1[203]}
  859.4 {dc_rd_data0[96] dc_rd_data0[103] dc_rd_data0[120] dc_rd_data1[32] dc_rd_data1[52]}
  859.5 {dc_rd_data0[226] dc_rd_data1[102] dc_rd_data1[103]}
  859.6 {dc_rd_data0[32] dc_rd_data0[230] dc_rd_data1[230]}
  859.7 {dc_rd_data0[166] dc_rd_data1[180]}
  859.8 {dc_rd_data1[38]}
  859.9 {dc_rd_data1[166]}
  860.0 {dc_rd_data1[223] dc_rd_data1[248]}
  860.1 {dc_rd_data0[224] dc_rd_data1[244]}
  860.3 {dc_rd_data1[95]}
  860.6 {dc_rd_data0[159]}
  860.7 {dc_rd_data0[21] dc_rd_data0[184] dc_rd_data1[159]}
  860.9 {dc_rd_data0[36] dc_rd_data1[184]}
  861.0 {dc_rd_data0[31] dc_rd_data1[31] dc_rd_data1[120]}
  861.1 {dc_rd_data0[56]}
  861.8 {dc_rd_data0[241] dc_rd_data1[56]}
  861.9 {dc_rd_data0[238]}
  862.8 {dc_rd_data0[72]}
  862.9 {dc_rd_data1[241]}
  863.0 {dc_rd_data0[232] dc_rd_data1[24]}
  863.1 {dc_rd_data0[116]}
  863.4 {dc_rd_data0[52] dc_rd_data0[128] dc_rd_data1[201]}
  863.6 {dc_rd_data0[104] dc_rd_data0[180]}
  863.7 {dc_rd_data0[177] dc_rd_data0[192]}
  863.8 {dc_rd_data0[174] dc_rd_data1[177] dc_rd_data1[238]}
  864.0 {dc_rd_data1[137]}
  864.5 {dc_rd_data1[72] dc_rd_data1[169]}
  864.7 {dc_rd_data0[8] dc_rd_data0[188] dc_rd_data1[174] dc_rd_data1[232]}
  864.9 {dc_rd_data0[132] dc_rd_data0[168]}
  865.1 {dc_rd_data0[200]}
  865.2 {dc_rd_data0[240]}
  865.3 {dc_rd_data1[8]}
  865.6 {dc_rd_data0[40] dc_rd_data0[115] dc_rd_data1[168]}
  865.7 {dc_rd_data1[104]}
  865.8 {dc_rd_data0[48] dc_rd_data0[112]}
  866.0 {dc_rd_data0[234]}
  866.1 {dc_rd_data1[240]}
  866.4 {dc_rd_data1[40]}
  866.6 {dc_rd_data0[243]}
  866.7 {dc_rd_data0[169]}
  867.0 {dc_rd_data0[176]}
  867.2 {dc_rd_data1[48] dc_rd_data1[85] dc_rd_data1[234]}
  867.5 {dc_rd_data0[170]}
  867.6 {dc_rd_data0[144] dc_rd_data1[176]}
  867.7 {dc_rd_data1[115]}
  867.8 {dc_rd_data0[51]}
  868.0 {dc_rd_data1[76]}
  868.1 {dc_rd_data1[132] dc_rd_data1[170]}
  868.2 {dc_rd_data0[83]}
  868.4 {dc_rd_data1[112] dc_rd_data1[243]}
  868.5 {dc_rd_data0[117]}
  868.6 {dc_rd_data0[80] dc_rd_data0[179] dc_rd_data1[51]}
  868.7 {dc_rd_data0[136]}
  869.0 {dc_rd_data0[211] dc_rd_data1[12]}
  869.3 {dc_rd_data1[179]}
  869.6 {dc_rd_data0[219] dc_rd_data1[144]}
  869.7 {dc_rd_data0[208] dc_rd_data0[221] dc_rd_data1[83]}
  869.9 {dc_rd_data1[136]}
  870.1 {dc_rd_data0[91]}
  870.2 {dc_rd_data0[19]}
  870.5 {dc_rd_data1[80] dc_rd_data1[208]}
  870.6 {dc_rd_data0[53] dc_rd_data1[19] dc_rd_data1[117]}
  870.7 {dc_rd_data0[16]}
  870.8 {dc_rd_data1[211]}
  870.9 {dc_rd_data0[67]}
  871.1 {dc_rd_data0[147]}
  871.3 {dc_rd_data0[233]}
  871.5 {dc_rd_data1[16] dc_rd_data1[53] dc_rd_data1[147]}
  871.6 {dc_rd_data1[213]}
  871.7 {dc_rd_data0[109] dc_rd_data1[67]}
  871.8 {dc_rd_data0[22] dc_rd_data0[155]}
  871.9 {dc_rd_data0[157] dc_rd_data1[219]}
  872.0 {dc_rd_data1[22]}
  872.1 {dc_rd_data1[97] dc_rd_data1[253]}
  872.2 {dc_rd_data0[27]}
  872.3 {dc_rd_data1[91]}
  872.4 {dc_rd_data0[220]}
  872.8 {dc_rd_data1[155]}
  872.9 {dc_rd_data0[92] dc_rd_data1[233]}
  873.2 {dc_rd_data1[27]}
  873.5 {dc_rd_data1[105]}
  873.7 {dc_rd_data0[45] dc_rd_data0[194]}
  873.8 {dc_rd_data0[97] dc_rd_data1[109]}
  874.1 {dc_rd_data0[239] dc_rd_data1[225]}
  874.3 {dc_rd_data0[156]}
  874.5 {dc_rd_data0[130] dc_rd_data0[225]}
  874.6 {dc_rd_data0[201] dc_rd_data0[213] dc_rd_data1[45] dc_rd_data1[220]}
  874.7 {dc_rd_data0[28] dc_rd_data0[111] dc_rd_data0[126] dc_rd_data0[254]}
  874.8 {dc_rd_data0[202]}
  875.1 {dc_rd_data1[92] dc_rd_data1[189]}
  875.4 {dc_rd_data0[74] dc_rd_data0[110]}
  875.5 {dc_rd_data1[156]}
  875.6 {dc_rd_data0[105] dc_rd_data0[137]}
  875.7 {dc_rd_data0[99]}
  876.0 {dc_rd_data1[28] dc_rd_data1[239]}
  876.1 {dc_rd_data0[175]}
  876.2 {dc_rd_data0[196]}
  876.5 {dc_rd_data0[193]}
  876.6 {dc_rd_data0[163]}
  876.7 {dc_rd_data0[210] dc_rd_data1[111]}
  876.8 {dc_rd_data0[47] dc_rd_data1[175]}
  877.0 {dc_rd_data1[202]}
  877.1 {dc_rd_data0[129]}
  877.2 {dc_rd_data1[99]}
  877.3 {dc_rd_data0[242]}
  877.4 {dc_rd_data0[82] dc_rd_data0[138]}
  877.5 {dc_rd_data0[3] dc_rd_data1[74]}
  877.6 {dc_rd_data0[35] dc_rd_data0[46] dc_rd_data0[114] dc_rd_data1[47]}
  877.7 {dc_rd_data1[64] dc_rd_data1[110]}
  877.8 {dc_rd_data0[1] dc_rd_data0[10] dc_rd_data1[138]}
  878.1 {dc_rd_data1[35] dc_rd_data1[163]}
  878.2 {dc_rd_data0[207]}
  878.4 {dc_rd_data1[10]}
  878.5 {dc_rd_data0[79] dc_rd_data1[3] dc_rd_data1[242]}
  878.6 {dc_rd_data0[78]}
  878.7 {dc_rd_data0[227] dc_rd_data1[46] dc_rd_data1[210]}
  878.9 {dc_rd_data0[146]}
  879.1 {dc_rd_data0[0] dc_rd_data1[82] dc_rd_data1[114] dc_rd_data1[227]}
  879.2 {dc_rd_data0[178]}
  879.4 {dc_rd_data1[146] dc_rd_data1[178]}
  879.6 {dc_rd_data0[18] dc_rd_data1[0]}
  879.7 {dc_rd_data0[206]}
  879.8 {dc_rd_data0[50]}
  879.9 {dc_rd_data0[65] dc_rd_data0[143] dc_rd_data1[207]}
  880.0 {dc_rd_data1[18] dc_rd_data1[50]}
  880.2 {dc_rd_data1[78] dc_rd_data1[79]}
  880.3 {dc_rd_data0[15]}
  880.7 {dc_rd_data1[143]}
  880.8 {dc_rd_data0[14]}
  880.9 {dc_rd_data0[149]}
  881.0 {dc_rd_data1[14]}
  881.1 {dc_rd_data1[15] dc_rd_data1[68]}
  881.3 {dc_rd_data1[206]}
  881.7 {dc_rd_data1[41]}
  881.9 {dc_rd_data0[142]}
  882.1 {dc_rd_data1[142]}
  882.3 {dc_rd_data0[244]}
  882.8 {dc_rd_data1[116] dc_rd_data1[149]}
  882.9 {dc_rd_data0[33]}
  883.1 {dc_rd_data0[41]}
  883.4 {dc_rd_data0[246]}
  883.5 {dc_rd_data0[118] dc_rd_data1[200]}
  883.8 {dc_rd_data1[33]}
  884.3 {dc_rd_data0[245]}
  884.4 {dc_rd_data0[86]}
  884.7 {dc_rd_data1[246]}
  884.9 {dc_rd_data0[214]}
  885.0 {dc_rd_data1[73]}
  885.1 {dc_rd_data0[182] dc_rd_data1[65]}
  885.2 {dc_rd_data1[1]}
  885.4 {dc_rd_data1[118]}
  885.5 {dc_rd_data0[54] dc_rd_data1[182]}
  885.9 {dc_rd_data0[237] dc_rd_data1[9] dc_rd_data1[131]}
  886.0 {dc_rd_data0[131] dc_rd_data1[4]}
  886.1 {dc_rd_data0[73] dc_rd_data0[75]}
  886.2 {dc_rd_data0[181]}
  886.3 {dc_rd_data1[54]}
  886.4 {dc_rd_data1[86] dc_rd_data1[195] dc_rd_data1[245]}
  886.5 {dc_rd_data0[195]}
  886.7 {dc_rd_data1[214]}
  886.8 {dc_rd_data0[150]}
  886.9 {dc_rd_data0[11]}
  887.1 {dc_rd_data0[9] dc_rd_data1[2]}
  887.4 {dc_rd_data1[181]}
  887.7 {dc_rd_data1[150] dc_rd_data1[237]}
  887.8 {dc_rd_data0[173]}
  887.9 {dc_rd_data0[43]}
  888.2 {dc_rd_data0[235]}
  888.7 {dc_rd_data1[173]}
  889.1 {dc_rd_data1[21]}
  889.6 {dc_rd_data1[43] dc_rd_data1[235]}
  890.1 {dc_rd_data0[107]}
  890.2 {dc_rd_data0[171]}
  890.4 {dc_rd_data0[77] dc_rd_data1[193]}
  890.5 {dc_rd_data1[107] dc_rd_data1[171]}
  891.2 {dc_rd_data0[205]}
  892.1 {dc_rd_data1[77]}
  892.4 {dc_rd_data0[66]}
  892.6 {dc_rd_data0[13]}
  892.8 {dc_rd_data1[129]}
  893.0 {dc_rd_data1[13]}
  893.1 {dc_rd_data1[161]}
  893.2 {dc_rd_data1[205]}
  893.4 {dc_rd_data0[161]}
  893.5 {dc_rd_data1[196]}
  893.6 {dc_rd_data0[141]}
  894.0 {dc_rd_data1[141]}
  894.4 {dc_rd_data1[236]}
  896.7 {dc_rd_data0[198]}
  897.1 {dc_rd_data0[70]}
  898.4 {dc_rd_data1[190]}
  898.7 {dc_rd_data1[198]}
  898.8 {dc_rd_data1[70]}
  899.0 {dc_rd_data0[134]}
  899.2 {dc_rd_data1[134]}
  899.4 {dc_rd_data0[6]}
  899.9 {dc_rd_data1[6]}
  901.1 {dc_rd_data0[125]}
  901.8 {dc_rd_data0[68]}
  902.2 {dc_rd_data0[4]}
  903.5 {dc_rd_data0[61] dc_rd_data1[125]}
  904.3 {dc_rd_data1[61]}
  905.2 {dc_rd_data0[139]}
  906.0 {dc_rd_data0[203]}
  906.4 {dc_rd_data0[253]}
  906.6 {dc_rd_data1[222]}
  906.9 {dc_rd_data0[222]}
  907.1 {dc_rd_data1[254]}
  908.0 {dc_rd_data0[62]}
  908.3 {dc_rd_data1[126]}
  909.3 {dc_rd_data0[189]}
  909.5 {dc_rd_data1[62]}
  918.3 {dc_rd_data1[30]}
  918.6 {dc_rd_data0[93]}
  919.1 {dc_rd_data1[94]}
  919.3 {dc_rd_data0[30]}
  920.7 {dc_rd_data1[221]}
  920.9 {dc_rd_data0[29]}
  921.1 {dc_rd_data1[93]}
  921.7 {dc_rd_data1[157]}
  922.0 {dc_rd_data1[29]}
  922.6 {dc_rd_data0[94]}
  932.4 {snp_op_valid}
  933.8 {dc_rd_data1[158]}
  940.5 {dc_rd_data0[158]}
  1083.0 {mshr_lk_idx[3]}
  1085.5 {mshr_lk_idx[1]}
  1094.0 {iq_apply_idx[1]}
  1106.0 {mshr_lk_idx[2]}
  1140.4 {mshr_inst_kind[0]}
  1152.6 {mshr_rsv_ways[0]}
  1154.9 {mshr_lk_idx[0]}
  1162.6 {mshr_rsv_ways[2]}
  1173.8 {mshr_rsv_ways[3]}
  1189.6 {mshr_rsv_ways[1]}
  1207.1 {mshr_inst_kind[1]}
  1212.7 {mshr_lk_hit}
  1255.7 {mshr_inst_aged}
  1281.5 {iq_apply_valid}
  1300.6 {iq_apply_urgent}
  1361.5 {mshr_lk_drain}
  1499.5 {core_creq_next_size[2]}
  1506.9 {core_creq_next_size[1]}
  1512.1 {core_creq_next_op[3]}
  1512.8 {core_creq_size[2]}
  1518.6 {core_creq_next_size[0]}
  1520.6 {core_creq_size[1]}
  1538.6 {core_creq_op[3]}
  1545.4 {core_creq_size[0]}
  1569.9 {core_creq_next_op[0]}
  1572.7 {core_creq_next_op[1]}
  1575.7 {core_creq_next_op[2]}
  1598.0 {core_creq_op[0]}
  1600.9 {core_creq_op[1]}
  1603.8 {core_creq_op[2]}
  1841.5 {mshr_fill_rd_data[*]}
  1946.6 {core_creq_next_valid}
  1950.5 {core_creq_next_addr[43]}
  1951.4 {core_creq_next_addr[30]}
  1951.6 {core_creq_next_addr[40]}
  1952.0 {core_creq_next_addr[9]}
  1952.3 {core_creq_next_addr[24]}
  1952.5 {core_creq_next_addr[16]}
  1953.4 {core_creq_next_addr[17]}
  1953.8 {core_creq_next_addr[44]}
  1954.6 {core_creq_next_addr[21]}
  1954.9 {core_creq_next_addr[27]}
  1956.3 {core_creq_next_addr[26]}
  1956.6 {core_creq_next_addr[39]}
  1957.5 {core_creq_next_addr[14]}
  1958.4 {core_creq_next_addr[22]}
  1959.6 {core_creq_next_addr[35]}
  1962.4 {core_creq_next_addr[20]}
  1966.8 {core_creq_valid}
  1995.4 {core_creq_addr[43]}
  1996.2 {core_creq_addr[30]}
  1996.5 {core_creq_addr[40]}
  1997.0 {core_creq_addr[9]}
  1997.1 {core_creq_addr[24]}
  1997.3 {core_creq_addr[16]}
  1998.2 {core_creq_addr[17]}
  1998.7 {core_creq_addr[44]}
  1999.7 {core_creq_addr[21]}
  2000.0 {core_creq_addr[27]}
  2001.4 {core_creq_addr[26]}
  2001.8 {core_creq_addr[39]}
  2002.6 {core_creq_addr[14]}
  2003.5 {core_creq_addr[22]}
  2004.3 {core_creq_next_addr[42]}
  2004.8 {core_creq_addr[35]}
  2005.9 {iq_apply_line[1] iq_apply_line[41]}
  2007.9 {core_creq_addr[20]}
  2008.8 {core_creq_next_addr[36]}
  2009.9 {core_creq_next_addr[10]}
  2010.4 {core_creq_next_addr[33]}
  2010.5 {core_creq_next_addr[12]}
  2011.0 {core_creq_next_addr[13]}
  2012.3 {core_creq_next_addr[18]}
  2012.9 {core_creq_next_addr[31]}
  2013.1 {core_creq_next_addr[28] core_creq_next_addr[41]}
  2014.1 {core_creq_next_addr[15]}
  2014.6 {core_creq_next_addr[37]}
  2015.2 {core_creq_next_addr[6]}
  2015.9 {core_creq_next_addr[32]}
  2016.0 {core_creq_next_addr[47]}
  2016.1 {iq_apply_line[6]}
  2016.2 {core_creq_next_addr[8]}
  2016.4 {iq_apply_line[14] iq_apply_line[26] iq_apply_line[38]}
  2017.6 {core_creq_next_addr[29]}
  2017.8 {iq_apply_line[31]}
  2018.0 {core_creq_next_addr[7]}
  2018.4 {iq_apply_line[30]}
  2020.2 {iq_apply_line[11] iq_apply_line[12] iq_apply_line[27]}
  2021.6 {iq_apply_line[9] iq_apply_line[17] iq_apply_line[20] iq_apply_line[29]}
  2021.7 {core_creq_next_addr[25] iq_apply_line[5] iq_apply_line[8]}
  2022.0 {iq_apply_line[10] iq_apply_line[13] iq_apply_line[15]}
  2023.2 {iq_apply_line[32] iq_apply_line[34]}
  2026.1 {iq_apply_line[35] iq_apply_line[37]}
  2051.8 {core_creq_addr[42]}
  2056.3 {core_creq_addr[36]}
  2057.0 {iq_apply_line[16] iq_apply_line[18] iq_apply_line[22] iq_apply_line[24] iq_apply_line[28] iq_apply_line[33]}
  2057.5 {core_creq_addr[10]}
  2058.0 {core_creq_addr[33]}
  2058.3 {core_creq_addr[12]}
  2058.8 {core_creq_addr[13]}
  2060.2 {core_creq_addr[18]}
  2060.9 {core_creq_addr[31]}
  2061.0 {core_creq_addr[28] core_creq_addr[41]}
  2061.9 {core_creq_addr[15]}
  2062.6 {core_creq_addr[37]}
  2063.3 {core_creq_addr[6]}
  2063.9 {core_creq_addr[32]}
  2064.1 {core_creq_addr[47]}
  2064.3 {core_creq_addr[8]}
  2065.8 {core_creq_addr[29]}
  2066.0 {core_creq_addr[7]}
  2070.1 {core_creq_addr[25]}
  2070.6 {core_creq_next_addr[45]}
  2072.7 {core_creq_next_addr[23]}
  2075.2 {core_creq_next_addr[38]}
  2079.5 {core_creq_next_addr[19]}
  2121.3 {core_creq_addr[45]}
  2123.6 {core_creq_addr[23]}
  2126.3 {core_creq_addr[38]}
  2130.6 {core_creq_addr[19]}
  2131.7 {iq_apply_line[0]}
  2135.7 {iq_apply_line[2]}
  2139.2 {iq_apply_line[4]}
  2144.4 {iq_apply_line[21] iq_apply_line[25]}
  2144.5 {iq_apply_line[7]}
  2148.1 {iq_apply_line[40]}
  2175.0 {iq_apply_line[19] iq_apply_line[39]}
  2181.7 {core_creq_next_addr[34]}
  2183.0 {core_creq_next_addr[46]}
  2188.9 {core_creq_next_addr[11]}
  2195.7 {iq_apply_line[23]}
  2238.2 {core_creq_addr[34]}
  2239.8 {core_creq_addr[46]}
  2246.0 {core_creq_addr[11]}
  2293.9 {snp_op_line[0]}
  2294.1 {snp_op_line[21] snp_op_line[25]}
  2294.8 {snp_op_line[2] snp_op_line[4]}
  2296.2 {snp_op_line[19]}
  2296.4 {snp_op_line[7] snp_op_line[39] snp_op_line[40]}
  2299.9 {iq_apply_line[3]}
  2302.2 {iq_apply_line[36]}
  2310.9 {snp_op_line[1]}
  2311.3 {snp_op_line[15]}
  2312.3 {snp_op_line[41]}
  2312.5 {snp_op_line[31] snp_op_line[33]}
  2313.3 {snp_op_line[6] snp_op_line[9]}
  2313.4 {snp_op_line[16] snp_op_line[18]}
  2313.5 {snp_op_line[5] snp_op_line[11] snp_op_line[12] snp_op_line[20] snp_op_line[26] snp_op_line[37]}
  2314.2 {snp_op_line[28]}
  2315.3 {snp_op_line[34]}
  2315.7 {snp_op_line[13] snp_op_line[17]}
  2315.9 {snp_op_line[8] snp_op_line[10] snp_op_line[14] snp_op_line[22] snp_op_line[24] snp_op_line[29] snp_op_line[30]}
  2316.1 {snp_op_line[35]}
  2317.0 {snp_op_line[27] snp_op_line[32] snp_op_line[38]}
  2322.3 {core_creq_next_addr[5]}
  2342.0 {snp_op_line[3]}
  2342.8 {snp_op_line[36]}
  2363.4 {core_creq_next_wdata[*]}
  2377.6 {snp_op_line[23]}
  2385.9 {mshr_inst_prim_beat}
  2386.6 {core_creq_addr[5]}
  2387.5 {core_creq_next_id[0] core_creq_next_id[1] core_creq_next_id[2] core_creq_next_id[3] core_creq_next_id[4]}
  2387.8 {core_creq_next_id[5]}
  2415.0 {core_creq_next_addr[4]}
  2416.6 {core_creq_next_addr[3]}
  2428.9 {core_creq_next_addr[2]}
  2429.8 {mshr_inst_line[23]}
  2430.3 {core_creq_wdata[*]}
  2431.2 {core_creq_next_wstrb[3] core_creq_next_wstrb[7] core_creq_next_wstrb[15] core_creq_next_wstrb[23] core_creq_next_wstrb[31]}
  2434.8 {core_creq_next_wstrb[11] core_creq_next_wstrb[27]}
  2436.4 {core_creq_next_wstrb[10] core_creq_next_wstrb[26]}
  2436.7 {core_creq_next_wstrb[5]}
  2439.7 {core_creq_next_wstrb[17] core_creq_next_wstrb[18]}
  2440.1 {core_creq_next_wstrb[6]}
  2441.6 {core_creq_next_wstrb[4]}
  2443.1 {core_creq_next_wstrb[0] core_creq_next_wstrb[1] core_creq_next_wstrb[2]}
  2444.9 {core_creq_next_wstrb[9] core_creq_next_wstrb[25]}
  2445.3 {core_creq_next_wstrb[8] core_creq_next_wstrb[24]}
  2448.1 {core_creq_next_wstrb[14] core_creq_next_wstrb[16] core_creq_next_wstrb[30]}
  2448.2 {core_creq_next_wstrb[12] core_creq_next_wstrb[28]}
  2448.3 {core_creq_next_wstrb[21]}
  2448.4 {core_creq_next_wstrb[13] core_creq_next_wstrb[29]}
  2448.5 {core_creq_next_wstrb[22]}
  2448.6 {core_creq_next_wstrb[20]}
  2455.6 {core_creq_id[1] core_creq_id[2] core_creq_id[3] core_creq_id[4] core_creq_id[5]}
  2455.8 {core_creq_id[0]}
  2464.3 {core_creq_next_wstrb[19]}
  2475.8 {core_creq_wstrb[0] core_creq_wstrb[1] core_creq_wstrb[2]}
  2477.9 {core_creq_wstrb[3] core_creq_wstrb[7] core_creq_wstrb[15] core_creq_wstrb[23] core_creq_wstrb[31]}
  2481.3 {core_creq_addr[4]}
  2482.7 {core_creq_addr[3]}
  2483.1 {core_creq_wstrb[18]}
  2483.5 {core_creq_wstrb[11] core_creq_wstrb[27]}
  2485.0 {core_creq_wstrb[10] core_creq_wstrb[26]}
  2485.2 {core_creq_wstrb[5]}
  2488.0 {core_creq_wstrb[17]}
  2488.3 {core_creq_wstrb[6]}
  2488.6 {core_creq_wstrb[9] core_creq_wstrb[25]}
  2489.3 {core_creq_wstrb[24]}
  2489.5 {core_creq_wstrb[8]}
  2489.6 {core_creq_wstrb[4]}
  2491.3 {core_creq_wstrb[21]}
  2492.5 {core_creq_next_amo[2]}
  2493.0 {core_creq_addr[2]}
  2493.2 {core_creq_wstrb[19]}
  2493.3 {core_creq_wstrb[13] core_creq_wstrb[29]}
  2493.4 {core_creq_wstrb[12] core_creq_wstrb[14] core_creq_wstrb[28] core_creq_wstrb[30]}
  2495.0 {core_creq_next_amo[0] core_creq_next_amo[1]}
  2495.5 {core_creq_wstrb[16]}
  2495.8 {core_creq_next_amo[3]}
  2495.9 {core_creq_wstrb[22]}
  2496.0 {core_creq_wstrb[20]}
  2498.6 {mshr_inst_line[36]}
  2501.7 {mshr_inst_line[3]}
  2504.5 {core_creq_next_addr[0]}
  2509.3 {core_creq_next_addr[1]}
  2534.5 {mshr_inst_line[19] mshr_inst_line[22]}
  2534.7 {mshr_inst_line[18]}
  2535.0 {mshr_inst_line[0] mshr_inst_line[4]}
  2535.2 {mshr_inst_line[16] mshr_inst_line[29]}
  2536.7 {mshr_inst_prim_id[5]}
  2536.8 {mshr_inst_line[8] mshr_inst_line[13]}
  2536.9 {mshr_inst_line[1] mshr_inst_line[2]}
  2537.0 {mshr_inst_line[5] mshr_inst_line[6] mshr_inst_line[14] mshr_inst_line[15] mshr_inst_line[24] mshr_inst_line[25] mshr_inst_line[26] mshr_inst_line[30] mshr_inst_line[31] mshr_inst_line[33] mshr_inst_line[34] mshr_inst_line[37] mshr_inst_line[40] mshr_inst_prim_id[0] mshr_inst_prim_id[1] mshr_inst_prim_id[2] mshr_inst_prim_id[3] mshr_inst_prim_id[4]}
  2537.1 {mshr_inst_line[17] mshr_inst_line[27] mshr_inst_line[32]}
  2537.2 {mshr_inst_line[20] mshr_inst_line[21] mshr_inst_line[28] mshr_inst_line[35] mshr_inst_line[38] mshr_inst_line[39]}
  2537.3 {mshr_inst_line[7] mshr_inst_line[9] mshr_inst_line[10] mshr_inst_line[11] mshr_inst_line[12] mshr_inst_line[41]}
  2554.7 {core_creq_addr[0]}
  2559.0 {core_creq_addr[1]}
  2566.6 {core_creq_amo[2]}
  2569.4 {core_creq_amo[0] core_creq_amo[1]}
  2570.1 {core_creq_amo[3]}
  2655.1 {snp_op_entry[1]}
  2655.4 {snp_op_entry[0] snp_op_entry[2]}
  2658.1 {mshr_inst_state[0]}
  2658.4 {mshr_inst_state[1] mshr_inst_state[2] mshr_inst_vic[*] mshr_inst_way[*]}
  2667.9 {iq_apply_idx[0] iq_apply_idx[2] snp_op_kind}
}

set unit_output_budgets(jl2_req_pipe) {
  218.3 {vb_data[107] vb_data[216] vb_data[256] vb_data[269] vb_data[271] vb_data[275] vb_data[281] vb_data[282] vb_data[299] vb_data[303] vb_data[307] vb_data[333] vb_data[335] vb_data[339] vb_data[342] vb_data[344] vb_data[345] vb_data[367] vb_data[371] vb_data[385] vb_data[397] vb_data[399] vb_data[403] vb_data[406] vb_data[408] vb_data[409] vb_data[410] vb_data[428] vb_data[429] vb_data[431] vb_data[435] vb_data[449] vb_data[461] vb_data[463] vb_data[467] vb_data[470] vb_data[473] vb_data[474] vb_data[493] vb_data[495]}
  220.6 {vb_data[283] vb_data[284] vb_data[285] vb_data[310] vb_data[313] vb_data[317] vb_data[346] vb_data[347] vb_data[348] vb_data[349] vb_data[374] vb_data[377] vb_data[381] vb_data[411] vb_data[413] vb_data[438] vb_data[441] vb_data[475] vb_data[477] vb_data[505]}
  220.9 {vb_data[314] vb_data[315] vb_data[351] vb_data[378] vb_data[379] vb_data[415] vb_data[442] vb_data[479] vb_data[506]}
  223.1 {vb_data[414]}
  235.4 {vb_data[0] vb_data[10] vb_data[13] vb_data[70] vb_data[77] vb_data[141] vb_data[198] vb_data[202] vb_data[205] vb_data[394]}
  236.3 {vb_data[15] vb_data[16] vb_data[17] vb_data[19] vb_data[25] vb_data[42] vb_data[43] vb_data[47] vb_data[48] vb_data[49] vb_data[51] vb_data[74] vb_data[79] vb_data[80] vb_data[81] vb_data[83] vb_data[88] vb_data[89] vb_data[106] vb_data[111] vb_data[112] vb_data[113] vb_data[115] vb_data[143] vb_data[144] vb_data[145] vb_data[147] vb_data[152] vb_data[153] vb_data[170] vb_data[171] vb_data[172] vb_data[175] vb_data[176] vb_data[177] vb_data[179] vb_data[207] vb_data[208] vb_data[209] vb_data[211] vb_data[217] vb_data[234] vb_data[235] vb_data[239] vb_data[240] vb_data[241] vb_data[270] vb_data[274] vb_data[291] vb_data[296] vb_data[302] vb_data[306] vb_data[308] vb_data[334] vb_data[338] vb_data[355] vb_data[359] vb_data[360] vb_data[363] vb_data[366] vb_data[370] vb_data[372] vb_data[398] vb_data[402] vb_data[419] vb_data[424] vb_data[434] vb_data[436] vb_data[437] vb_data[462] vb_data[466] vb_data[469] vb_data[472] vb_data[483] vb_data[487] vb_data[488] vb_data[498] vb_data[499] vb_data[500] vb_data[501]}
  237.0 {vb_data[300] vb_data[364] vb_data[478]}
  239.1 {vb_data[350] vb_data[382] vb_data[510]}
  239.3 {vb_data[56] vb_data[120] vb_data[184] vb_data[248] vb_data[287] vb_data[502]}
  242.3 {vb_data[262] vb_data[326] vb_data[390] vb_data[454]}
  244.3 {vb_data[94]}
  252.2 {vb_data[24] vb_data[108] vb_data[126] vb_data[157] vb_data[221] vb_data[222] vb_data[254]}
  252.4 {vb_data[387] vb_data[451]}
  252.5 {vb_data[319]}
  252.6 {vb_data[447] vb_data[511]}
  253.3 {vb_data[64]}
  253.4 {vb_data[388]}
  253.6 {vb_data[6] vb_data[134]}
  253.9 {vb_data[66] vb_data[341] vb_data[389] vb_data[453]}
  254.9 {vb_data[44]}
  255.3 {vb_data[14] vb_data[18] vb_data[20] vb_data[30] vb_data[31] vb_data[35] vb_data[40] vb_data[46] vb_data[50] vb_data[52] vb_data[75] vb_data[78] vb_data[82] vb_data[84] vb_data[99] vb_data[103] vb_data[104] vb_data[110] vb_data[114] vb_data[116] vb_data[142] vb_data[146] vb_data[148] vb_data[163] vb_data[168] vb_data[178] vb_data[180] vb_data[181] vb_data[189] vb_data[206] vb_data[210] vb_data[212] vb_data[213] vb_data[227] vb_data[231] vb_data[232] vb_data[242] vb_data[243] vb_data[244] vb_data[245] vb_data[246] vb_data[253] vb_data[268] vb_data[272] vb_data[297] vb_data[304] vb_data[305] vb_data[312] vb_data[318] vb_data[332] vb_data[336] vb_data[368] vb_data[369] vb_data[376] vb_data[400] vb_data[412] vb_data[432] vb_data[433] vb_data[440] vb_data[446] vb_data[464] vb_data[476] vb_data[489] vb_data[492] vb_data[496] vb_data[497] vb_data[504]}
  257.3 {vb_data[316] vb_data[380] vb_data[383]}
  259.5 {vb_data[131]}
  259.7 {vb_data[258]}
  268.8 {vb_data[195]}
  270.3 {vb_data[204]}
  271.4 {vb_data[264] vb_data[456]}
  271.6 {vb_data[59] vb_data[95] vb_data[122] vb_data[123] vb_data[159] vb_data[223] vb_data[250]}
  271.7 {vb_data[128] vb_data[192]}
  271.9 {vb_data[85] vb_data[133] vb_data[197]}
  272.0 {vb_data[11] vb_data[130] vb_data[138] vb_data[139] vb_data[194] vb_data[203] vb_data[265] vb_data[266] vb_data[298] vb_data[328] vb_data[329] vb_data[330] vb_data[362] vb_data[426] vb_data[427] vb_data[458] vb_data[490] vb_data[491]}
  272.2 {vb_data[1] vb_data[9] vb_data[26] vb_data[27] vb_data[28] vb_data[29] vb_data[33] vb_data[41] vb_data[54] vb_data[57] vb_data[58] vb_data[61] vb_data[62] vb_data[65] vb_data[73] vb_data[86] vb_data[90] vb_data[91] vb_data[92] vb_data[93] vb_data[118] vb_data[121] vb_data[125] vb_data[150] vb_data[154] vb_data[155] vb_data[156] vb_data[158] vb_data[173] vb_data[182] vb_data[185] vb_data[186] vb_data[214] vb_data[218] vb_data[219] vb_data[220] vb_data[233] vb_data[237] vb_data[249]}
  272.4 {vb_data[8] vb_data[72] vb_data[200]}
  273.6 {vb_data[140]}
  274.3 {vb_data[322]}
  274.5 {vb_data[2]}
  274.6 {iq_apply_grant}
  276.3 {vb_data[190]}
  277.9 {vb_data[4] vb_data[68]}
  279.6 {vb_data[259]}
  279.7 {vb_data[3]}
  281.4 {vb_data[196]}
  285.2 {vb_data[460]}
  285.6 {vb_data[252]}
  285.8 {vb_data[188]}
  286.0 {vb_data[384] vb_data[392] vb_data[448]}
  286.2 {vb_data[136] vb_data[444] vb_data[508]}
  286.3 {vb_data[21] vb_data[418] vb_data[482]}
  286.6 {vb_data[132]}
  286.7 {vb_data[320]}
  286.8 {vb_data[236] vb_data[277]}
  287.1 {vb_data[23] vb_data[87] vb_data[151] vb_data[215] vb_data[393] vb_data[457]}
  287.2 {vb_data[224] vb_data[396]}
  287.6 {vb_data[301] vb_data[309] vb_data[352] vb_data[353] vb_data[416] vb_data[417] vb_data[425] vb_data[480]}
  287.7 {vb_data[225] vb_data[226] vb_data[230] vb_data[238] vb_data[247] vb_data[251] vb_data[278] vb_data[280] vb_data[288] vb_data[290] vb_data[294] vb_data[295] vb_data[311] vb_data[354] vb_data[358] vb_data[361] vb_data[365] vb_data[373] vb_data[375] vb_data[405] vb_data[422] vb_data[423] vb_data[430] vb_data[439] vb_data[443] vb_data[481] vb_data[486] vb_data[494] vb_data[503] vb_data[507]}
  287.8 {vb_data[32] vb_data[45] vb_data[96] vb_data[97] vb_data[129] vb_data[149] vb_data[160] vb_data[161] vb_data[193] vb_data[386] vb_data[445] vb_data[450]}
  287.9 {vb_data[22] vb_data[34] vb_data[38] vb_data[39] vb_data[53] vb_data[55] vb_data[98] vb_data[102] vb_data[105] vb_data[109] vb_data[117] vb_data[119] vb_data[162] vb_data[166] vb_data[167] vb_data[169] vb_data[174] vb_data[183] vb_data[187] vb_data[267] vb_data[331]}
  288.2 {vb_data[509]}
  288.8 {vb_data[12] vb_data[76]}
  291.5 {vb_data[452]}
  296.9 {vb_data[67] vb_data[324]}
  297.1 {vb_data[260]}
  297.3 {vb_data[137] vb_data[201]}
  297.8 {vb_data[5] vb_data[60] vb_data[69] vb_data[124] vb_data[276] vb_data[325] vb_data[340] vb_data[395] vb_data[404] vb_data[459] vb_data[468]}
  298.1 {vb_data[191]}
  298.3 {vb_data[63] vb_data[127]}
  298.5 {vb_data[261]}
  298.6 {vb_data[257]}
  298.9 {vb_data[323]}
  299.2 {vb_data[255]}
  299.3 {vb_data[321]}
  299.4 {vb_data[7] vb_data[36] vb_data[101]}
  299.5 {vb_data[37]}
  299.7 {vb_data[100] vb_data[164] vb_data[165]}
  300.0 {vb_data[71] vb_data[135] vb_data[199]}
  300.3 {vb_data[286]}
  300.5 {vb_data[228]}
  300.8 {vb_data[292] vb_data[420] vb_data[484]}
  300.9 {vb_data[229]}
  301.1 {vb_data[337]}
  301.2 {vb_data[273] vb_data[279] vb_data[343] vb_data[357] vb_data[401] vb_data[407] vb_data[465] vb_data[471]}
  301.3 {vb_data[293]}
  301.4 {vb_data[263] vb_data[327] vb_data[356] vb_data[391] vb_data[421] vb_data[455] vb_data[485]}
  302.0 {vb_data[289]}
  332.7 {mshr_fill_rd_en}
  484.1 {snp_data[195]}
  520.7 {core_rsp_data[64]}
  524.2 {core_rsp_data[66] core_rsp_data[85] core_rsp_data[133]}
  524.4 {core_rsp_data[197]}
  524.7 {snp_data[452]}
  528.3 {core_rsp_data[131] core_rsp_data[195]}
  532.5 {core_rsp2_data[25] core_rsp2_data[26] core_rsp2_data[43] core_rsp2_data[47] core_rsp2_data[51] core_rsp2_data[77] core_rsp2_data[79] core_rsp2_data[83] core_rsp2_data[86] core_rsp2_data[88] core_rsp2_data[89] core_rsp2_data[107] core_rsp2_data[111] core_rsp2_data[115] core_rsp2_data[129] core_rsp2_data[141] core_rsp2_data[143] core_rsp2_data[147] core_rsp2_data[150] core_rsp2_data[152] core_rsp2_data[153] core_rsp2_data[154] core_rsp2_data[172] core_rsp2_data[173] core_rsp2_data[175] core_rsp2_data[179] core_rsp2_data[193] core_rsp2_data[205] core_rsp2_data[207] core_rsp2_data[211] core_rsp2_data[214] core_rsp2_data[216] core_rsp2_data[217] core_rsp2_data[218] core_rsp2_data[237] core_rsp2_data[239]}
  532.7 {core_rsp2_data[0] core_rsp2_data[13] core_rsp2_data[15] core_rsp2_data[19]}
  535.3 {core_rsp_data[63] core_rsp_data[191] core_rsp_data[255]}
  537.4 {core_rsp2_data[27] core_rsp2_data[28] core_rsp2_data[29] core_rsp2_data[54] core_rsp2_data[57] core_rsp2_data[61] core_rsp2_data[90] core_rsp2_data[91] core_rsp2_data[92] core_rsp2_data[93] core_rsp2_data[118] core_rsp2_data[121] core_rsp2_data[125] core_rsp2_data[155] core_rsp2_data[157] core_rsp2_data[182] core_rsp2_data[185] core_rsp2_data[219] core_rsp2_data[221] core_rsp2_data[249]}
  538.1 {core_rsp2_data[58] core_rsp2_data[59] core_rsp2_data[95] core_rsp2_data[122] core_rsp2_data[123] core_rsp2_data[159] core_rsp2_data[186] core_rsp2_data[223] core_rsp2_data[250]}
  542.7 {core_rsp2_data[158]}
  543.5 {core_rsp_data[132]}
  543.8 {core_rsp_data[60] core_rsp_data[124] core_rsp_data[127]}
  555.9 {core_rsp2_data[10] core_rsp2_data[70] core_rsp2_data[138] core_rsp2_data[198] core_rsp2_data[202]}
  557.6 {core_rsp2_data[17] core_rsp2_data[35] core_rsp2_data[40] core_rsp2_data[42] core_rsp2_data[46] core_rsp2_data[48] core_rsp2_data[49] core_rsp2_data[50] core_rsp2_data[52] core_rsp2_data[74] core_rsp2_data[78] core_rsp2_data[80] core_rsp2_data[81] core_rsp2_data[82] core_rsp2_data[99] core_rsp2_data[103] core_rsp2_data[104] core_rsp2_data[106] core_rsp2_data[110] core_rsp2_data[112] core_rsp2_data[113] core_rsp2_data[114] core_rsp2_data[116] core_rsp2_data[142] core_rsp2_data[144] core_rsp2_data[145] core_rsp2_data[146] core_rsp2_data[163] core_rsp2_data[168] core_rsp2_data[170] core_rsp2_data[171] core_rsp2_data[176] core_rsp2_data[177] core_rsp2_data[178] core_rsp2_data[180] core_rsp2_data[181] core_rsp2_data[206] core_rsp2_data[208] core_rsp2_data[209] core_rsp2_data[210] core_rsp2_data[213] core_rsp2_data[227] core_rsp2_data[231] core_rsp2_data[232] core_rsp2_data[234] core_rsp2_data[235] core_rsp2_data[240] core_rsp2_data[241] core_rsp2_data[242] core_rsp2_data[243] core_rsp2_data[244] core_rsp2_data[245]}
  557.8 {core_rsp2_data[14] core_rsp2_data[16] core_rsp2_data[18]}
  560.0 {core_rsp_data[204]}
  561.9 {core_rsp_data[3]}
  563.5 {core_rsp2_data[31] core_rsp2_data[56] core_rsp2_data[120] core_rsp2_data[184] core_rsp2_data[246] core_rsp2_data[248]}
  564.7 {core_rsp_data[2]}
  566.5 {core_rsp_data[140]}
  573.2 {core_rsp_data[201]}
  574.0 {core_rsp_data[21]}
  574.3 {core_rsp_data[137]}
  577.8 {core_rsp_data[4]}
  578.1 {core_rsp_data[68]}
  581.0 {core_rsp_data[5] core_rsp_data[69]}
  581.4 {core_rsp_data[162] core_rsp_data[226]}
  582.5 {core_rsp_data[67]}
  583.0 {core_rsp_data[75]}
  583.3 {core_rsp2_data[6] core_rsp2_data[134]}
  583.5 {core_rsp_data[11]}
  586.7 {core_rsp2_data[94]}
  587.4 {core_rsp_data[189]}
  587.5 {core_rsp_data[130] core_rsp_data[194]}
  588.1 {core_rsp_data[196]}
  588.2 {core_rsp2_data[44] core_rsp2_data[108] core_rsp2_data[222]}
  588.6 {core_rsp_data[253]}
  588.8 {core_rsp_data[190]}
  589.3 {core_rsp_data[236]}
  589.5 {core_rsp_data[76]}
  589.7 {core_rsp_data[12]}
  590.2 {core_rsp2_data[191] core_rsp2_data[255]}
  592.3 {core_rsp2_data[126] core_rsp2_data[254]}
  595.6 {core_rsp_data[188] core_rsp_data[252]}
  600.2 {core_rsp_data[139] core_rsp_data[203]}
  601.8 {core_rsp2_data[24]}
  604.3 {core_rsp2_data[64] core_rsp2_data[131]}
  604.4 {core_rsp2_data[195]}
  604.9 {core_rsp2_data[63]}
  606.2 {core_rsp_data[128] core_rsp_data[192]}
  606.7 {core_rsp_data[20] core_rsp_data[84] core_rsp_data[148] core_rsp_data[212]}
  607.3 {dc_rd_bank_set[22]}
  607.4 {dc_rd_bank_set[23] dc_rd_bank_set[24] dc_rd_bank_set[25]}
  609.8 {core_rsp_data[30]}
  612.4 {dc_rd_bank_set[26]}
  613.9 {core_rsp_data[172]}
  614.5 {core_rsp2_data[60] core_rsp2_data[124] core_rsp2_data[127]}
  615.6 {core_rsp_data[33]}
  615.9 {core_rsp_data[65]}
  616.1 {core_rsp_data[24]}
  616.4 {core_rsp_data[1]}
  616.5 {core_rsp_data[44] core_rsp_data[108]}
  616.9 {core_rsp2_data[2]}
  617.9 {core_rsp_data[158]}
  619.3 {core_rsp_data[157] core_rsp_data[221]}
  621.4 {core_rsp_data[62]}
  621.9 {core_rsp2_data[132]}
  622.8 {core_rsp2_data[66] core_rsp2_data[85] core_rsp2_data[133] core_rsp2_data[197]}
  624.2 {core_rsp2_data[204]}
  627.3 {core_rsp2_data[12] core_rsp2_data[20] core_rsp2_data[30] core_rsp2_data[41] core_rsp2_data[62] core_rsp2_data[75] core_rsp2_data[76] core_rsp2_data[84] core_rsp2_data[148] core_rsp2_data[156] core_rsp2_data[189] core_rsp2_data[190] core_rsp2_data[212] core_rsp2_data[220] core_rsp2_data[233] core_rsp2_data[236] core_rsp2_data[253]}
  631.6 {core_rsp_data[23]}
  631.7 {core_rsp_data[151]}
  631.9 {core_rsp_data[87] core_rsp_data[215]}
  634.5 {core_rsp_data[126]}
  635.4 {core_rsp_data[254]}
  638.1 {core_rsp_data[222]}
  640.9 {core_rsp_data[17] core_rsp_data[135] core_rsp_data[145]}
  641.0 {core_rsp2_data[3] core_rsp_data[7]}
  641.1 {core_rsp_data[81] core_rsp_data[209]}
  641.2 {core_rsp_data[199]}
  641.6 {core_rsp_data[36] core_rsp_data[100] core_rsp_data[164] core_rsp_data[228]}
  641.7 {core_rsp_data[71] core_rsp_data[165]}
  642.4 {core_rsp2_data[9] core_rsp2_data[73]}
  642.5 {core_rsp_data[37] core_rsp_data[229]}
  642.6 {core_rsp2_data[33]}
  642.9 {core_rsp2_data[1] core_rsp2_data[8] core_rsp2_data[65] core_rsp2_data[72] core_rsp2_data[200] core_rsp_data[101]}
  645.8 {core_rsp2_data[140]}
  647.5 {core_rsp_data[149]}
  648.4 {mshr_inst_grant}
  649.1 {core_rsp_data[136]}
  650.1 {core_rsp_data[213]}
  650.3 {core_rsp_data[200]}
  651.7 {core_rsp_data[105]}
  651.8 {core_rsp_data[94] core_rsp_data[169]}
  652.0 {core_rsp2_data[252]}
  652.5 {core_rsp2_data[188]}
  653.3 {core_rsp2_data[136]}
  653.5 {core_rsp2_data[21]}
  653.6 {core_rsp_data[185]}
  653.9 {core_rsp_data[8] core_rsp_data[57] core_rsp_data[121]}
  654.2 {core_rsp_data[72]}
  654.6 {core_rsp_data[152]}
  654.7 {core_rsp_data[41] core_rsp_data[216]}
  654.8 {core_rsp_data[88]}
  655.2 {core_rsp2_data[224]}
  655.5 {core_rsp_data[161] core_rsp_data[249]}
  655.6 {core_rsp_data[48]}
  655.8 {core_rsp_data[160] core_rsp_data[224] core_rsp_data[225]}
  655.9 {core_rsp2_data[225] core_rsp2_data[230] core_rsp2_data[238] core_rsp2_data[247] core_rsp2_data[251] core_rsp_data[22] core_rsp_data[98] core_rsp_data[166] core_rsp_data[230]}
  656.0 {core_rsp2_data[32] core_rsp2_data[96] core_rsp2_data[160] core_rsp_data[129]}
  656.1 {core_rsp2_data[97] core_rsp_data[39] core_rsp_data[96]}
  656.2 {core_rsp2_data[226] core_rsp_data[32] core_rsp_data[59] core_rsp_data[97] core_rsp_data[123] core_rsp_data[167] core_rsp_data[176] core_rsp_data[233] core_rsp_data[251]}
  656.3 {core_rsp2_data[23] core_rsp2_data[45] core_rsp2_data[87] core_rsp2_data[137] core_rsp2_data[151] core_rsp2_data[161] core_rsp2_data[201] core_rsp2_data[215] core_rsp_data[34] core_rsp_data[45] core_rsp_data[117] core_rsp_data[238] core_rsp_data[247]}
  656.4 {core_rsp2_data[22] core_rsp2_data[34] core_rsp2_data[38] core_rsp2_data[39] core_rsp2_data[53] core_rsp2_data[55] core_rsp2_data[98] core_rsp2_data[102] core_rsp2_data[105] core_rsp2_data[109] core_rsp2_data[117] core_rsp2_data[119] core_rsp2_data[149] core_rsp2_data[166] core_rsp2_data[167] core_rsp2_data[169] core_rsp2_data[174] core_rsp2_data[183] core_rsp2_data[187] core_rsp_data[38] core_rsp_data[53] core_rsp_data[55] core_rsp_data[102] core_rsp_data[109] core_rsp_data[119] core_rsp_data[174] core_rsp_data[183]}
  656.7 {core_rsp2_data[4] core_rsp2_data[68] core_rsp2_data[162] core_rsp_data[187]}
  657.1 {core_rsp_data[193]}
  657.2 {core_rsp_data[138]}
  657.5 {core_rsp_data[9] core_rsp_data[73]}
  657.6 {snp_op_grant}
  658.0 {core_rsp_data[240]}
  658.2 {core_rsp_data[150]}
  658.5 {core_rsp_data[93] core_rsp_data[125] core_rsp_data[155]}
  658.8 {core_rsp_data[29] core_rsp_data[61]}
  658.9 {core_rsp_data[92] core_rsp_data[220]}
  659.0 {core_rsp_data[28] core_rsp_data[43] core_rsp_data[156] core_rsp_data[170] core_rsp_data[179] core_rsp_data[184] core_rsp_data[211]}
  659.1 {core_rsp_data[80] core_rsp_data[103] core_rsp_data[112] core_rsp_data[144]}
  659.2 {core_rsp_data[10] core_rsp_data[54] core_rsp_data[74] core_rsp_data[79] core_rsp_data[83] core_rsp_data[141] core_rsp_data[168] core_rsp_data[202] core_rsp_data[207]}
  659.3 {core_rsp_data[13] core_rsp_data[16] core_rsp_data[19] core_rsp_data[47] core_rsp_data[51] core_rsp_data[56] core_rsp_data[107] core_rsp_data[111] core_rsp_data[115] core_rsp_data[147] core_rsp_data[175] core_rsp_data[208]}
  659.4 {core_rsp_data[15] core_rsp_data[143]}
  659.5 {core_rsp_data[86] core_rsp_data[118] core_rsp_data[173] core_rsp_data[180] core_rsp_data[181] core_rsp_data[214]}
  659.6 {core_rsp_data[26] core_rsp_data[40] core_rsp_data[154] core_rsp_data[182] core_rsp_data[210]}
  659.7 {core_rsp_data[18] core_rsp_data[110] core_rsp_data[146]}
  659.8 {core_rsp_data[35] core_rsp_data[82]}
  659.9 {core_rsp_data[27] core_rsp_data[52] core_rsp_data[70] core_rsp_data[91] core_rsp_data[116] core_rsp_data[219]}
  660.0 {core_rsp_data[99] core_rsp_data[104] core_rsp_data[163] core_rsp_data[198] core_rsp_data[205]}
  660.1 {core_rsp_data[6] core_rsp_data[122] core_rsp_data[134]}
  660.2 {core_rsp_data[77] core_rsp_data[90] core_rsp_data[218]}
  660.3 {core_rsp_data[46] core_rsp_data[171]}
  660.4 {core_rsp_data[177]}
  660.6 {core_rsp_data[50] core_rsp_data[95] core_rsp_data[142] core_rsp_data[178] core_rsp_data[223]}
  660.7 {core_rsp_data[106]}
  660.8 {core_rsp_data[120] core_rsp_data[243]}
  660.9 {core_rsp_data[14] core_rsp_data[31] core_rsp_data[159]}
  661.0 {core_rsp_data[42] core_rsp_data[114] core_rsp_data[245]}
  661.2 {core_rsp_data[235]}
  661.3 {core_rsp_data[89] core_rsp_data[217]}
  661.4 {core_rsp_data[0] core_rsp_data[78] core_rsp_data[206]}
  661.5 {core_rsp_data[58] core_rsp_data[186]}
  661.7 {core_rsp_data[239]}
  661.8 {core_rsp2_data[196] core_rsp_data[25] core_rsp_data[49] core_rsp_data[153]}
  661.9 {core_rsp_data[113] core_rsp_data[244]}
  662.0 {core_rsp_data[246] core_rsp_data[250]}
  662.1 {core_rsp2_data[11] core_rsp2_data[128] core_rsp2_data[130] core_rsp2_data[139] core_rsp2_data[192] core_rsp2_data[194] core_rsp2_data[203]}
  662.2 {core_rsp_data[231]}
  662.3 {core_rsp_data[232] core_rsp_data[237]}
  662.4 {core_rsp_data[227] core_rsp_data[242]}
  662.7 {core_rsp_data[234] core_rsp_data[248]}
  662.8 {core_rsp_data[241]}
  677.0 {snp_data[107] snp_data[216] snp_data[281] snp_data[282] snp_data[299] snp_data[303] snp_data[307] snp_data[333] snp_data[335] snp_data[339] snp_data[342] snp_data[344] snp_data[345] snp_data[367] snp_data[371] snp_data[385] snp_data[397] snp_data[399] snp_data[403] snp_data[406] snp_data[408] snp_data[409] snp_data[410] snp_data[428] snp_data[429] snp_data[431] snp_data[435] snp_data[449] snp_data[461] snp_data[463] snp_data[467] snp_data[470] snp_data[473] snp_data[474] snp_data[493] snp_data[495]}
  677.2 {snp_data[256] snp_data[269] snp_data[271] snp_data[275]}
  683.2 {snp_data[283] snp_data[284] snp_data[285] snp_data[310] snp_data[313] snp_data[317] snp_data[346] snp_data[347] snp_data[348] snp_data[349] snp_data[374] snp_data[377] snp_data[381] snp_data[411] snp_data[413] snp_data[438] snp_data[441] snp_data[475] snp_data[477] snp_data[505]}
  683.6 {snp_data[314] snp_data[315] snp_data[351] snp_data[378] snp_data[379] snp_data[415] snp_data[442] snp_data[479] snp_data[506]}
  684.2 {core_rsp2_data[5] core_rsp2_data[69]}
  684.4 {core_rsp2_data[67]}
  686.1 {snp_data[414]}
  697.2 {core_rsp2_data[36] core_rsp2_data[164] core_rsp2_data[228]}
  697.7 {core_rsp2_data[101]}
  698.2 {core_rsp2_data[37]}
  698.4 {core_rsp2_data[7] core_rsp2_data[71] core_rsp2_data[100] core_rsp2_data[135] core_rsp2_data[165] core_rsp2_data[199] core_rsp2_data[229]}
  733.6 {snp_data[300] snp_data[364] snp_data[478]}
  737.2 {snp_data[262] snp_data[326] snp_data[390] snp_data[454]}
  738.8 {snp_data[350] snp_data[382] snp_data[510]}
  743.8 {core_inv_valid}
  751.9 {snp_data[66] snp_data[341] snp_data[389] snp_data[453]}
  752.3 {snp_data[388]}
  754.9 {mshr_fill_rd_idx[0] mshr_fill_rd_idx[1] mshr_fill_rd_idx[2]}
  768.8 {snp_data[10] snp_data[70] snp_data[198] snp_data[202] snp_data[394]}
  769.0 {snp_data[77] snp_data[141] snp_data[205]}
  769.2 {snp_data[0] snp_data[13]}
  769.9 {snp_data[319]}
  771.3 {snp_data[17] snp_data[42] snp_data[48] snp_data[49] snp_data[74] snp_data[80] snp_data[81] snp_data[106] snp_data[112] snp_data[113] snp_data[144] snp_data[145] snp_data[170] snp_data[171] snp_data[176] snp_data[177] snp_data[208] snp_data[209] snp_data[234] snp_data[235] snp_data[240] snp_data[241] snp_data[291] snp_data[296] snp_data[302] snp_data[306] snp_data[308] snp_data[334] snp_data[338] snp_data[355] snp_data[359] snp_data[360] snp_data[366] snp_data[370] snp_data[372] snp_data[398] snp_data[402] snp_data[419] snp_data[424] snp_data[434] snp_data[436] snp_data[437] snp_data[462] snp_data[466] snp_data[469] snp_data[483] snp_data[487] snp_data[488] snp_data[498] snp_data[499] snp_data[500] snp_data[501]}
  771.5 {snp_data[16] snp_data[270] snp_data[274]}
  771.7 {snp_data[15] snp_data[19] snp_data[25] snp_data[43] snp_data[47] snp_data[51] snp_data[79] snp_data[83] snp_data[88] snp_data[89] snp_data[111] snp_data[115] snp_data[143] snp_data[147] snp_data[152] snp_data[153] snp_data[172] snp_data[175] snp_data[179] snp_data[207] snp_data[211] snp_data[217] snp_data[239] snp_data[363] snp_data[472]}
  774.4 {mshr_lr_release}
  776.8 {snp_data[56] snp_data[120] snp_data[184] snp_data[248] snp_data[287] snp_data[387] snp_data[502]}
  778.9 {snp_data[451]}
  779.4 {dc_wr_data[*]}
  779.5 {snp_data[316] snp_data[380] snp_data[383]}
  782.3 {snp_data[14] snp_data[18] snp_data[20] snp_data[30] snp_data[31] snp_data[35] snp_data[40] snp_data[46] snp_data[50] snp_data[52] snp_data[75] snp_data[78] snp_data[82] snp_data[84] snp_data[99] snp_data[103] snp_data[104] snp_data[110] snp_data[114] snp_data[116] snp_data[142] snp_data[146] snp_data[148] snp_data[163] snp_data[168] snp_data[178] snp_data[180] snp_data[181] snp_data[189] snp_data[206] snp_data[210] snp_data[212] snp_data[213] snp_data[227] snp_data[231] snp_data[232] snp_data[242] snp_data[243] snp_data[244] snp_data[245] snp_data[246] snp_data[253] snp_data[268] snp_data[272] snp_data[297] snp_data[304] snp_data[305] snp_data[312] snp_data[318] snp_data[332] snp_data[336] snp_data[368] snp_data[369] snp_data[376] snp_data[400] snp_data[412] snp_data[432] snp_data[433] snp_data[440] snp_data[446] snp_data[464] snp_data[476] snp_data[489] snp_data[492] snp_data[496] snp_data[497] snp_data[504]}
  808.7 {snp_data[64]}
  809.3 {snp_data[94]}
  810.1 {tag_core_rd_set[2] tag_core_rd_set[6]}
  810.7 {tag_core_rd_set[4]}
  817.0 {snp_data[6] snp_data[134]}
  817.4 {snp_data[447] snp_data[511]}
  818.9 {snp_data[392]}
  821.8 {snp_data[444] snp_data[508]}
  822.7 {snp_data[301] snp_data[309] snp_data[353] snp_data[425]}
  822.8 {snp_data[288] snp_data[294] snp_data[354] snp_data[361] snp_data[365] snp_data[373] snp_data[405] snp_data[422] snp_data[430] snp_data[443] snp_data[486] snp_data[494] snp_data[507]}
  822.9 {snp_data[352] snp_data[416] snp_data[417] snp_data[480]}
  823.0 {snp_data[280] snp_data[290] snp_data[311] snp_data[375] snp_data[439] snp_data[481] snp_data[503]}
  823.1 {snp_data[278] snp_data[295] snp_data[358] snp_data[423]}
  824.6 {snp_data[264] snp_data[456]}
  825.1 {snp_data[258]}
  825.8 {snp_data[11] snp_data[128] snp_data[130] snp_data[138] snp_data[139] snp_data[192] snp_data[194] snp_data[203] snp_data[265] snp_data[266] snp_data[298] snp_data[328] snp_data[329] snp_data[330] snp_data[362] snp_data[426] snp_data[427] snp_data[458] snp_data[490] snp_data[491]}
  830.4 {tag_core_rd_set[0] tag_core_rd_set[1] tag_core_rd_set[3] tag_core_rd_set[5]}
  830.8 {snp_data[24]}
  831.6 {snp_data[108] snp_data[126] snp_data[222] snp_data[254]}
  832.0 {snp_data[157] snp_data[221]}
  838.9 {snp_data[44]}
  841.6 {snp_data[131]}
  855.2 {snp_data[85] snp_data[133] snp_data[197]}
  857.0 {snp_data[3]}
  860.2 {dc_rd_bank_set[1] dc_rd_bank_set[2] dc_rd_bank_set[3] dc_rd_bank_set[4] dc_rd_bank_set[5] dc_rd_bank_set[8] dc_rd_bank_set[9] dc_rd_bank_set[10] dc_rd_bank_set[11] dc_rd_bank_set[12] dc_rd_bank_set[15] dc_rd_bank_set[16] dc_rd_bank_set[17] dc_rd_bank_set[18] dc_rd_bank_set[19] dc_rd_bank_way[0] dc_rd_bank_way[1] dc_rd_bank_way[2] dc_rd_bank_way[3] dc_rd_bank_way[4] dc_rd_bank_way[5]}
  864.3 {snp_data[259]}
  864.9 {snp_data[4]}
  865.1 {snp_data[68]}
  867.7 {mshr_fill_rd_idx[3]}
  869.3 {snp_data[252]}
  869.5 {snp_data[188]}
  870.7 {snp_data[136]}
  873.2 {snp_data[224]}
  873.8 {snp_data[21]}
  874.1 {snp_data[23] snp_data[87] snp_data[151] snp_data[215]}
  874.6 {snp_data[225] snp_data[230] snp_data[238] snp_data[247] snp_data[251]}
  874.7 {snp_data[32] snp_data[45] snp_data[96] snp_data[160] snp_data[161]}
  874.8 {snp_data[22] snp_data[34] snp_data[38] snp_data[39] snp_data[53] snp_data[55] snp_data[97] snp_data[98] snp_data[102] snp_data[105] snp_data[109] snp_data[117] snp_data[119] snp_data[149] snp_data[166] snp_data[167] snp_data[169] snp_data[174] snp_data[183] snp_data[187] snp_data[226]}
  875.0 {snp_data[162]}
  876.2 {snp_data[129] snp_data[193]}
  882.9 {snp_data[277]}
  884.6 {snp_data[59] snp_data[95] snp_data[122] snp_data[123] snp_data[159] snp_data[223] snp_data[250]}
  886.0 {snp_data[9] snp_data[41] snp_data[62] snp_data[73] snp_data[156] snp_data[158] snp_data[220] snp_data[233]}
  886.2 {snp_data[26] snp_data[27] snp_data[28] snp_data[29] snp_data[33] snp_data[54] snp_data[57] snp_data[58] snp_data[61] snp_data[86] snp_data[90] snp_data[91] snp_data[92] snp_data[93] snp_data[118] snp_data[121] snp_data[125] snp_data[150] snp_data[154] snp_data[155] snp_data[173] snp_data[182] snp_data[185] snp_data[186] snp_data[214] snp_data[218] snp_data[219] snp_data[237] snp_data[249]}
  886.4 {snp_data[1] snp_data[65]}
  886.7 {snp_data[8] snp_data[72] snp_data[200]}
  893.9 {core_rsp2_beat}
  899.8 {snp_data[137] snp_data[201]}
  900.9 {snp_data[36]}
  901.0 {snp_data[7] snp_data[101]}
  901.2 {snp_data[37]}
  901.3 {snp_data[191]}
  901.4 {snp_data[100] snp_data[164]}
  901.5 {snp_data[165]}
  901.7 {snp_data[71] snp_data[135] snp_data[199]}
  901.9 {snp_data[325]}
  902.7 {snp_data[261]}
  903.8 {snp_data[228]}
  903.9 {snp_data[255]}
  904.5 {snp_data[229]}
  904.9 {snp_data[273] snp_data[279] snp_data[337] snp_data[343] snp_data[401] snp_data[407] snp_data[465] snp_data[471]}
  937.5 {snp_data[320]}
  944.9 {core_inv_line[6]}
  962.1 {vb_alloc_valid}
  963.1 {snp_data[5] snp_data[60] snp_data[69] snp_data[124]}
  964.0 {snp_data[63] snp_data[127]}
  966.4 {snp_data[276] snp_data[340] snp_data[404] snp_data[468]}
  966.8 {snp_data[292] snp_data[420] snp_data[484]}
  967.3 {snp_data[357]}
  967.5 {snp_data[293]}
  967.8 {vb_alloc_line[1]}
  968.2 {snp_data[263] snp_data[327] snp_data[356] snp_data[391] snp_data[421] snp_data[455] snp_data[485]}
  969.4 {vb_alloc_line[2] vb_alloc_line[3] vb_alloc_line[4]}
  980.0 {vb_alloc_line[5]}
  991.3 {vb_alloc_line[0]}
  995.6 {snp_done_dirty}
  1001.7 {mshr_alloc_prim_size64}
  1006.3 {vb_alloc_line[15] vb_alloc_line[39] vb_alloc_line[41]}
  1007.2 {vb_alloc_line[7] vb_alloc_line[10] vb_alloc_line[12] vb_alloc_line[13] vb_alloc_line[21] vb_alloc_line[24] vb_alloc_line[27] vb_alloc_line[28] vb_alloc_line[33] vb_alloc_line[37]}
  1008.9 {vb_alloc_line[40]}
  1012.7 {vb_alloc_line[6]}
  1020.6 {vb_alloc_line[17]}
  1021.4 {vb_alloc_line[8] vb_alloc_line[9] vb_alloc_line[11] vb_alloc_line[14] vb_alloc_line[16] vb_alloc_line[18] vb_alloc_line[19] vb_alloc_line[20] vb_alloc_line[22] vb_alloc_line[23] vb_alloc_line[25] vb_alloc_line[26] vb_alloc_line[29] vb_alloc_line[30] vb_alloc_line[31] vb_alloc_line[32] vb_alloc_line[34] vb_alloc_line[35] vb_alloc_line[36] vb_alloc_line[38]}
  1036.9 {iq_drop_line[20]}
  1098.1 {iq_drop_line[28]}
  1104.1 {iq_drop_line[5]}
  1105.6 {iq_drop_line[36]}
  1121.6 {iq_drop_line[31]}
  1134.3 {iq_drop_valid}
  1166.8 {iq_drop_line[1]}
  1168.5 {snp_done_state[1]}
  1169.5 {iq_drop_line[0]}
  1174.9 {iq_drop_line[32]}
  1175.2 {vb_alloc_txn[0] vb_alloc_txn[1] vb_alloc_txn[2] vb_alloc_txn[3] vb_alloc_txn[5]}
  1177.0 {iq_drop_line[3]}
  1178.7 {iq_drop_line[13] iq_drop_line[40]}
  1178.8 {iq_drop_line[39]}
  1184.2 {mshr_alloc_prim_valid}
  1197.7 {iq_drop_line[29]}
  1198.2 {iq_apply_done_valid}
  1204.8 {iq_drop_line[34]}
  1211.5 {iq_drop_line[12]}
  1213.1 {iq_drop_line[37]}
  1216.9 {iq_drop_line[23]}
  1221.0 {iq_drop_line[14]}
  1222.5 {iq_drop_line[10]}
  1226.0 {iq_drop_line[16]}
  1227.6 {iq_drop_line[9]}
  1228.3 {iq_drop_line[22]}
  1234.1 {iq_drop_line[33]}
  1237.6 {iq_drop_line[35]}
  1239.7 {iq_drop_line[38]}
  1245.6 {iq_drop_line[2]}
  1249.7 {snp_done_state[0]}
  1251.6 {iq_drop_line[30]}
  1255.1 {iq_drop_line[15]}
  1256.9 {iq_drop_line[11]}
  1270.1 {iq_drop_line[4]}
  1273.2 {iq_drop_line[17]}
  1274.9 {iq_drop_line[19]}
  1278.3 {iq_drop_line[25]}
  1278.9 {iq_drop_line[8]}
  1280.8 {iq_drop_line[24]}
  1283.2 {iq_drop_line[21]}
  1283.9 {iq_drop_line[7]}
  1292.4 {iq_drop_line[18]}
  1293.2 {iq_drop_line[27]}
  1293.9 {iq_drop_line[26]}
  1350.7 {tag_core_rd_en}
  1353.5 {iq_drop_line[41]}
  1372.9 {snp_done_valid}
  1386.1 {dc_rd_en[1]}
  1412.6 {dc_rd_en[0]}
  1456.0 {snp_data_valid}
  1484.0 {mshr_alloc_prim_beat mshr_alloc_prim_id[*]}
  1494.7 {mshr_alloc_state[1]}
  1498.7 {core_rsp_status[0]}
  1499.9 {mshr_alloc_vic[2]}
  1500.5 {mshr_alloc_vic[0] mshr_alloc_vic[1]}
  1516.4 {mshr_alloc_state[0]}
  1523.1 {snp_data_entry[0]}
  1523.7 {dc_wb_push_valid}
  1524.3 {mshr_alloc_state[2]}
  1534.4 {mshr_alloc_line[41]}
  1562.2 {snp_data_entry[2]}
  1566.4 {snp_done_data}
  1574.0 {snp_data_entry[1]}
  1585.1 {dc_wr_en[1]}
  1595.4 {core_rsp_status[1]}
  1608.7 {mshr_line_lost_valid}
  1633.7 {snp_data[204]}
  1638.0 {snp_data[322]}
  1638.5 {snp_data[190]}
  1639.7 {snp_data[2]}
  1641.9 {snp_data[196]}
  1650.8 {tag_wr_en}
  1666.4 {core_rsp_id[*]}
  1670.8 {core_rsp_release[0]}
  1674.6 {snp_data[445]}
  1677.9 {snp_data[509]}
  1684.0 {snp_data[132]}
  1686.7 {dc_wr_en[0]}
  1686.8 {snp_data[393]}
  1687.6 {snp_data[457]}
  1691.6 {snp_data[286]}
  1694.6 {snp_data[140]}
  1703.7 {snp_data[386]}
  1704.5 {snp_data[450]}
  1705.1 {snp_data[448]}
  1705.6 {snp_data[384]}
  1714.8 {snp_data[267]}
  1715.8 {snp_data[331]}
  1720.5 {snp_data[482]}
  1721.6 {snp_data[460]}
  1722.1 {snp_data[396]}
  1722.5 {core_rsp_release[1]}
  1723.0 {snp_data[418]}
  1728.4 {snp_data[236]}
  1734.2 {mshr_alloc_line[0] mshr_alloc_line[1] mshr_alloc_line[2] mshr_alloc_line[3] mshr_alloc_line[5] mshr_alloc_line[6] mshr_alloc_line[7] mshr_alloc_line[8] mshr_alloc_line[9] mshr_alloc_line[10] mshr_alloc_line[11] mshr_alloc_line[12] mshr_alloc_line[13] mshr_alloc_line[14] mshr_alloc_line[15] mshr_alloc_line[17] mshr_alloc_line[18] mshr_alloc_line[20] mshr_alloc_line[21] mshr_alloc_line[23] mshr_alloc_line[24] mshr_alloc_line[25] mshr_alloc_line[26] mshr_alloc_line[27] mshr_alloc_line[28] mshr_alloc_line[29] mshr_alloc_line[30] mshr_alloc_line[31] mshr_alloc_line[32] mshr_alloc_line[33] mshr_alloc_line[34] mshr_alloc_line[35]}
  1734.5 {mshr_alloc_line[4] mshr_alloc_line[16] mshr_alloc_line[19] mshr_alloc_line[22] mshr_alloc_line[36] mshr_alloc_line[37] mshr_alloc_line[38] mshr_alloc_line[39] mshr_alloc_line[40]}
  1738.8 {snp_data[12]}
  1740.0 {snp_data[76]}
  1742.9 {snp_data[459]}
  1743.3 {snp_data[395]}
  1746.9 {snp_data[260]}
  1752.1 {snp_data[324]}
  1753.6 {snp_data[321]}
  1753.7 {snp_data[257]}
  1761.3 {snp_data[289]}
  1768.7 {snp_data[323]}
  1769.6 {snp_data[67]}
  1778.2 {dc_wr_set[1] dc_wr_set[2] dc_wr_set[3] dc_wr_set[4] dc_wr_set[5]}
  1790.6 {core_rsp_last}
  1801.3 {dc_wb_kill_valid}
  1893.0 {dc_wr_set[6]}
  1969.5 {dc_rd_bank_set[6] dc_rd_bank_set[13] dc_rd_bank_set[20]}
  1974.1 {iq_apply_done_idx[1]}
  1981.6 {iq_apply_done_idx[0]}
  1984.5 {iq_apply_done_idx[2]}
  2016.4 {mshr_alloc_prim_op[2]}
  2021.0 {dc_wb_kill_way[1]}
  2022.0 {dc_wb_kill_way[0]}
  2024.2 {mshr_alloc_prim_op[3]}
  2029.7 {mshr_alloc_prim_op[0]}
  2031.7 {mshr_alloc_prim_op[1]}
  2047.8 {snp_done_entry[2]}
  2100.1 {vb_alloc_state[1]}
  2105.4 {mshr_tgt_park_valid}
  2131.4 {vb_alloc_state[2]}
  2136.2 {snp_done_redo}
  2141.7 {vb_alloc_state[0]}
  2168.0 {iq_drop_line[6]}
  2168.9 {vb_data_valid}
  2174.6 {vb_data_idx[0]}
  2201.5 {vb_data_idx[2]}
  2204.0 {snp_done_entry[0]}
  2205.8 {vb_data_idx[1]}
  2207.2 {snp_done_entry[1]}
  2208.9 {dc_rd_bank_way[7]}
  2209.7 {dc_rd_bank_way[6]}
  2226.5 {dc_wr_set[0]}
  2231.0 {mshr_tgt_done_valid}
  2244.5 {core_rsp2_valid}
  2267.4 {dc_wb_kill_set[1]}
  2274.5 {mshr_inst_done_valid}
  2292.0 {dc_wb_kill_set[4]}
  2295.9 {dc_wb_kill_set[5]}
  2296.1 {dc_wb_kill_set[2]}
  2296.6 {dc_wb_kill_set[6]}
  2297.6 {dc_wb_kill_set[3]}
  2298.3 {dc_wb_kill_set[0]}
  2315.9 {tag_wr_set[1]}
  2317.0 {tag_wr_set[4]}
  2318.2 {tag_wr_set[0]}
  2330.2 {tag_wr_set[2]}
  2330.7 {tag_wr_set[6]}
  2331.3 {tag_wr_set[3]}
  2331.9 {tag_wr_set[5]}
  2361.1 {core_rsp_valid}
  2362.1 {mshr_alloc_valid}
  2389.6 {dc_rd_set[1]}
  2389.8 {dc_rd_set[4]}
  2391.8 {dc_rd_way[1]}
  2393.0 {dc_rd_set[5] dc_rd_way[0]}
  2393.1 {dc_rd_set[2]}
  2393.6 {dc_rd_set[6]}
  2394.4 {dc_rd_set[3]}
  2394.9 {dc_rd_set[0]}
  2429.6 {mshr_alloc_kind[1]}
  2440.2 {mshr_tgt_park_write}
  2440.9 {vb_alloc_idx[0]}
  2445.8 {vb_alloc_idx[1]}
  2448.1 {dc_rd_bank_set[27]}
  2450.6 {mshr_alloc_way[0]}
  2455.2 {core_creq_grant}
  2457.1 {vb_alloc_idx[2]}
  2466.1 {mshr_alloc_kind[0]}
  2469.4 {mshr_rsv_set[1]}
  2470.1 {mshr_rsv_set[5]}
  2470.5 {mshr_rsv_set[2]}
  2470.6 {mshr_rsv_set[4]}
  2471.1 {vb_alloc_kind[0]}
  2471.2 {mshr_rsv_set[6]}
  2474.0 {mshr_rsv_set[3]}
  2474.1 {mshr_rsv_set[0]}
  2476.8 {dc_wr_way[0]}
  2482.0 {mshr_alloc_way[1]}
  2485.9 {vb_alloc_kind[1]}
  2494.1 {core_inv_line[1]}
  2494.4 {dc_wb_push_data[158]}
  2495.0 {core_inv_line[4]}
  2496.1 {core_inv_line[2]}
  2498.9 {core_inv_line[3]}
  2499.3 {dc_wb_push_data[94]}
  2500.3 {dc_wr_way[1]}
  2502.7 {core_inv_line[5]}
  2503.6 {tag_wr_row[16]}
  2503.8 {tag_wr_row[19]}
  2504.6 {dc_wb_push_data[9]}
  2504.7 {tag_wr_row[51]}
  2504.8 {dc_wb_push_data[73] tag_wr_row[71]}
  2506.1 {core_inv_line[0]}
  2506.3 {tag_wr_row[108]}
  2506.4 {tag_wr_row[81]}
  2506.6 {dc_wb_push_data[41]}
  2508.4 {dc_wb_push_data[205]}
  2508.6 {dc_wb_push_data[77]}
  2508.7 {dc_wb_push_data[13] dc_wb_push_data[141]}
  2509.4 {dc_wb_push_data[30]}
  2509.9 {dc_wb_push_data[233]}
  2510.0 {dc_wb_push_data[213]}
  2510.6 {dc_wb_push_data[237]}
  2510.8 {dc_wb_push_data[43]}
  2510.9 {core_inv_line[13]}
  2511.0 {dc_wb_push_data[107] dc_wb_push_data[173] dc_wb_push_data[235]}
  2511.3 {dc_wb_push_data[171]}
  2511.4 {core_inv_line[27]}
  2511.5 {core_inv_line[7]}
  2511.7 {core_inv_line[12]}
  2511.8 {core_inv_line[41]}
  2512.2 {core_inv_line[39]}
  2512.4 {core_inv_line[15]}
  2512.8 {dc_wb_push_data[143]}
  2512.9 {dc_wb_push_data[15]}
  2513.1 {core_inv_line[21]}
  2513.7 {core_inv_line[33]}
  2514.3 {dc_wb_push_data[200]}
  2514.4 {dc_wb_push_data[68]}
  2514.8 {dc_wb_push_data[244]}
  2514.9 {dc_wb_push_data[47] dc_wb_push_data[116] dc_wb_push_data[175]}
  2515.2 {dc_wb_push_data[180]}
  2515.3 {core_inv_line[35] dc_wb_push_data[52]}
  2515.7 {dc_wb_push_data[4]}
  2516.4 {core_inv_line[24]}
  2516.6 {core_inv_line[10]}
  2516.9 {core_inv_line[37]}
  2517.0 {core_inv_line[40] dc_wb_push_data[152]}
  2517.1 {dc_wb_push_data[88] dc_wb_push_data[216]}
  2517.2 {core_inv_line[9] core_inv_line[26] core_inv_line[36]}
  2517.3 {core_inv_line[11]}
  2517.4 {core_inv_line[8] core_inv_line[28] dc_wb_push_data[36]}
  2517.5 {dc_wb_push_data[208]}
  2517.6 {core_inv_line[22] dc_wb_push_data[16] dc_wb_push_data[203]}
  2517.8 {dc_wb_push_data[139] dc_wb_push_data[228]}
  2518.1 {core_inv_line[29]}
  2518.2 {dc_wb_push_data[100]}
  2518.3 {core_inv_line[34] dc_wb_push_data[57] dc_wb_push_data[185]}
  2518.4 {core_inv_line[31] dc_wb_push_data[211]}
  2518.5 {core_inv_line[23] dc_wb_push_data[19] dc_wb_push_data[83]}
  2518.6 {dc_wb_push_data[105] dc_wb_push_data[147] dc_wb_push_data[164]}
  2518.7 {dc_wb_push_data[67]}
  2518.8 {core_inv_line[17]}
  2518.9 {dc_wb_push_data[33]}
  2519.2 {dc_wb_push_data[48] dc_wb_push_data[249]}
  2519.3 {dc_wb_push_data[121]}
  2519.4 {core_inv_line[25] dc_wb_push_data[115] tag_wr_row[2]}
  2519.5 {dc_wb_push_data[240] dc_wb_push_data[243]}
  2519.6 {dc_wb_push_data[51] dc_wb_push_data[176]}
  2519.8 {dc_wb_push_data[179]}
  2519.9 {tag_wr_row[0] tag_wr_row[1]}
  2520.3 {dc_wb_push_data[56]}
  2520.7 {core_inv_line[18]}
  2520.8 {dc_wb_push_data[196]}
  2520.9 {dc_wb_push_data[60] dc_wb_push_data[241]}
  2521.0 {tag_wr_row[114]}
  2521.1 {dc_wb_push_data[20]}
  2521.2 {dc_wb_push_data[177] tag_wr_row[115]}
  2521.4 {dc_wb_push_data[148]}
  2521.5 {tag_wr_row[40]}
  2521.6 {tag_wr_row[39] tag_wr_row[116]}
  2521.7 {core_inv_line[14] dc_wb_push_data[84] dc_wb_push_data[124]}
  2521.8 {core_inv_line[16]}
  2521.9 {tag_wr_row[38]}
  2522.1 {dc_wb_push_data[169]}
  2522.2 {core_inv_line[38]}
  2522.3 {dc_wb_push_data[212]}
  2522.6 {core_inv_line[32] dc_wb_push_data[149]}
  2522.7 {tag_wr_row[76]}
  2523.1 {core_inv_line[19]}
  2523.4 {core_inv_line[20]}
  2523.5 {tag_wr_row[77] tag_wr_row[78]}
  2523.6 {core_inv_line[30] dc_wb_push_data[154]}
  2523.9 {dc_wb_push_data[90]}
  2524.1 {dc_wb_push_data[26]}
  2524.3 {dc_wb_push_data[165]}
  2524.4 {dc_wb_push_data[21]}
  2524.6 {dc_wb_push_data[7] dc_wb_push_data[69]}
  2524.8 {dc_wb_push_data[5]}
  2524.9 {dc_wb_push_data[137]}
  2525.0 {dc_wb_push_data[229]}
  2525.2 {dc_wb_push_data[188]}
  2525.3 {dc_wb_push_data[135]}
  2525.4 {dc_wb_push_data[236]}
  2525.5 {dc_wb_push_data[71] dc_wb_push_data[201]}
  2525.6 {dc_wb_push_data[49]}
  2526.2 {dc_wb_push_data[199]}
  2526.3 {dc_wb_push_data[252]}
  2526.4 {dc_wb_push_data[23]}
  2526.6 {dc_wb_push_data[29]}
  2526.7 {dc_wb_push_data[12]}
  2526.8 {mshr_lk_line[6]}
  2526.9 {dc_wb_push_data[151]}
  2527.1 {dc_wb_push_data[76]}
  2527.5 {dc_wb_push_data[93]}
  2527.6 {dc_wb_push_data[255]}
  2527.9 {dc_wb_push_data[87]}
  2528.1 {dc_wb_push_data[127]}
  2528.4 {dc_wb_push_data[215]}
  2528.5 {dc_wb_push_data[44] dc_wb_push_data[108] dc_wb_push_data[191]}
  2528.7 {dc_wb_push_data[58]}
  2529.0 {dc_wb_push_data[63] tag_wr_row[143]}
  2529.2 {dc_wb_push_data[11] tag_wr_row[117]}
  2529.3 {dc_wb_push_data[37]}
  2529.5 {dc_wb_push_data[75]}
  2529.6 {mshr_lk_line[1]}
  2530.0 {dc_wb_push_data[133]}
  2530.1 {dc_wb_push_data[101]}
  2530.3 {dc_wb_push_data[197]}
  2530.5 {mshr_lk_line[0] mshr_lk_line[2] mshr_lk_line[3] mshr_lk_line[4] mshr_lk_line[5]}
  2530.9 {dc_wb_push_data[17]}
  2531.7 {dc_wb_push_data[81]}
  2531.9 {dc_wb_push_data[145] dc_wb_push_data[172]}
  2532.3 {dc_wb_push_data[140]}
  2532.4 {dc_wb_push_data[209]}
  2533.0 {dc_wb_push_data[85]}
  2533.1 {dc_wb_push_data[61]}
  2533.5 {mshr_tgt_done_idx[2]}
  2534.0 {dc_wb_push_data[125]}
  2535.0 {dc_wb_push_data[6]}
  2535.1 {dc_wb_push_data[134]}
  2535.8 {dc_wb_push_data[70]}
  2535.9 {dc_wb_push_data[198]}
  2537.0 {mshr_tgt_done_idx[1]}
  2537.2 {mshr_tgt_done_idx[0]}
  2537.4 {dc_wb_push_data[204]}
  2539.3 {dc_wb_push_data[150]}
  2539.5 {dc_wb_push_data[181]}
  2539.9 {dc_wb_push_data[54]}
  2540.0 {dc_wb_push_data[195]}
  2540.1 {dc_wb_push_data[182]}
  2540.2 {dc_wb_push_data[131] dc_wb_push_data[214]}
  2540.3 {dc_wb_push_data[86] dc_wb_push_data[245] mshr_tgt_done_idx[3]}
  2540.7 {dc_wb_push_data[118]}
  2540.8 {dc_wb_push_data[246]}
  2541.2 {mshr_lk_line[7] mshr_lk_line[8] mshr_lk_line[9] mshr_lk_line[10] mshr_lk_line[11] mshr_lk_line[12] mshr_lk_line[13] mshr_lk_line[14] mshr_lk_line[15] mshr_lk_line[16] mshr_lk_line[17] mshr_lk_line[18] mshr_lk_line[19] mshr_lk_line[20] mshr_lk_line[21] mshr_lk_line[22] mshr_lk_line[23] mshr_lk_line[24] mshr_lk_line[25] mshr_lk_line[26] mshr_lk_line[27] mshr_lk_line[28] mshr_lk_line[29] mshr_lk_line[31] mshr_lk_line[32] mshr_lk_line[33] mshr_lk_line[35] mshr_lk_line[36] mshr_lk_line[37] mshr_lk_line[38] mshr_lk_line[39] mshr_lk_line[40] mshr_lk_line[41]}
  2541.3 {dc_wb_push_data[157] dc_wb_push_data[222]}
  2541.4 {dc_wb_push_data[142]}
  2541.8 {dc_wb_push_data[14]}
  2541.9 {dc_wb_push_data[206]}
  2542.1 {dc_wb_push_data[0] dc_wb_push_data[221]}
  2542.2 {dc_wb_push_data[18] dc_wb_push_data[50]}
  2542.3 {dc_wb_push_data[78]}
  2542.4 {dc_wb_push_data[146] dc_wb_push_data[178]}
  2542.5 {dc_wb_push_data[227]}
  2542.7 {dc_wb_push_data[46] dc_wb_push_data[79] dc_wb_push_data[207]}
  2542.8 {dc_wb_push_data[35] dc_wb_push_data[82] dc_wb_push_data[114]}
  2542.9 {dc_wb_push_data[10]}
  2543.0 {dc_wb_push_data[138] dc_wb_push_data[163] dc_wb_push_data[242]}
  2543.1 {dc_wb_push_data[210]}
  2543.2 {dc_wb_push_data[62]}
  2543.4 {dc_wb_push_data[99]}
  2543.5 {dc_wb_push_data[110]}
  2543.6 {dc_wb_push_data[28]}
  2543.7 {dc_wb_push_data[74]}
  2543.8 {dc_wb_push_data[65] dc_wb_push_data[156]}
  2543.9 {dc_wb_push_data[202]}
  2544.1 {dc_wb_push_data[111] tag_wr_row[24]}
  2544.2 {dc_wb_push_data[1]}
  2544.3 {dc_wb_push_data[239] tag_wr_row[17]}
  2544.4 {dc_wb_push_data[92]}
  2544.5 {dc_wb_push_data[220]}
  2544.6 {dc_wb_push_data[27] dc_wb_push_data[161]}
  2544.8 {dc_wb_push_data[155]}
  2545.4 {dc_wb_push_data[91]}
  2545.6 {dc_wb_push_data[219]}
  2545.7 {tag_wr_row[124]}
  2545.9 {tag_wr_row[118]}
  2546.2 {dc_wb_push_data[80]}
  2546.3 {tag_wr_row[8]}
  2546.5 {dc_wb_push_data[170] tag_wr_row[25]}
  2546.6 {dc_wb_push_data[144]}
  2547.0 {dc_wb_push_data[8] dc_wb_push_data[40]}
  2547.1 {dc_wb_push_data[112]}
  2547.2 {dc_wb_push_data[234]}
  2547.3 {dc_wb_push_data[168]}
  2547.5 {tag_wr_row[66]}
  2547.6 {tag_wr_row[89]}
  2547.7 {dc_wb_push_data[3] dc_wb_push_data[72] dc_wb_push_data[129] tag_wr_row[53]}
  2547.8 {dc_wb_push_data[104] tag_wr_row[93]}
  2547.9 {dc_wb_push_data[193] tag_wr_row[149]}
  2548.1 {dc_wb_push_data[232] tag_wr_row[151]}
  2548.4 {tag_wr_row[80]}
  2548.9 {dc_wb_push_data[31]}
  2549.0 {dc_wb_push_data[159] dc_wb_push_data[184]}
  2549.2 {tag_wr_row[90]}
  2549.4 {dc_wb_push_data[2] dc_wb_push_data[103] tag_wr_row[7]}
  2549.5 {dc_wb_push_data[95] dc_wb_push_data[120]}
  2549.6 {dc_wb_push_data[223] tag_wr_row[60]}
  2549.7 {tag_wr_row[86]}
  2549.8 {dc_wb_push_data[248] tag_wr_row[43]}
  2549.9 {tag_wr_row[9]}
  2550.0 {tag_wr_row[87] tag_wr_row[110]}
  2550.1 {dc_wb_push_data[25]}
  2550.2 {dc_wb_push_data[153] dc_wb_push_data[231] tag_wr_row[10]}
  2550.3 {tag_wr_row[34]}
  2550.8 {dc_wb_push_data[59] dc_wb_push_data[89]}
  2550.9 {dc_wb_push_data[189] dc_wb_push_data[217]}
  2551.0 {dc_wb_push_data[42] tag_wr_row[32]}
  2551.3 {dc_wb_push_data[45] dc_wb_push_data[225] tag_wr_row[41] tag_wr_row[129]}
  2551.4 {dc_wb_push_data[123]}
  2551.5 {tag_wr_row[36]}
  2551.6 {dc_wb_push_data[253] tag_wr_row[31]}
  2551.7 {dc_wb_push_data[66] dc_wb_push_data[106] tag_wr_row[125]}
  2551.8 {tag_wr_row[49]}
  2551.9 {dc_wb_push_data[97]}
  2552.0 {dc_wb_push_data[22] dc_wb_push_data[109] dc_wb_push_data[218] mshr_lk_line[30] mshr_lk_line[34] tag_wr_row[15] tag_wr_row[148]}
  2552.1 {tag_wr_row[46] tag_wr_row[127]}
  2552.3 {dc_wb_push_data[254] tag_wr_row[88]}
  2552.4 {dc_wb_push_data[53]}
  2552.6 {tag_wr_row[18] tag_wr_row[121]}
  2552.7 {dc_wb_push_data[126] tag_wr_row[12] tag_wr_row[29]}
  2552.8 {tag_wr_row[3]}
  2553.0 {dc_wb_push_data[136]}
  2553.1 {dc_wb_push_data[117] tag_wr_row[14] tag_wr_row[109] tag_wr_row[123]}
  2553.2 {tag_wr_row[13] tag_wr_row[141]}
  2553.3 {tag_wr_row[6]}
  2553.4 {tag_wr_row[20]}
  2553.5 {tag_wr_row[112]}
  2553.6 {tag_wr_row[62] tag_wr_row[135]}
  2553.7 {dc_wb_push_data[113] tag_wr_row[99]}
  2553.8 {tag_wr_row[4] tag_wr_row[27]}
  2554.0 {tag_wr_row[30] tag_wr_row[33] tag_wr_row[84]}
  2554.2 {tag_wr_row[145] tag_wr_row[150]}
  2554.3 {tag_wr_row[22] tag_wr_row[72] tag_wr_row[122]}
  2554.4 {tag_wr_row[146]}
  2554.5 {tag_wr_row[28] tag_wr_row[37]}
  2554.6 {tag_wr_row[103]}
  2554.7 {tag_wr_row[47] tag_wr_row[85] tag_wr_row[92] tag_wr_row[140]}
  2554.8 {dc_wb_push_data[174] tag_wr_row[26] tag_wr_row[44] tag_wr_row[137]}
  2554.9 {tag_wr_row[120] tag_wr_row[131]}
  2555.1 {tag_wr_row[21] tag_wr_row[35] tag_wr_row[101]}
  2555.2 {tag_wr_row[23] tag_wr_row[48] tag_wr_row[111]}
  2555.3 {tag_wr_row[113]}
  2555.4 {tag_wr_row[98] tag_wr_row[132] tag_wr_row[136]}
  2555.5 {dc_wb_push_data[238] tag_wr_row[142]}
  2555.6 {tag_wr_row[11] tag_wr_row[130]}
  2555.8 {tag_wr_row[5] tag_wr_row[55] tag_wr_row[102] tag_wr_row[107]}
  2555.9 {dc_wb_push_data[186] tag_wr_row[68] tag_wr_row[73] tag_wr_row[104] tag_wr_row[133]}
  2556.0 {tag_wr_row[65] tag_wr_row[82]}
  2556.1 {tag_wr_row[138] tag_wr_row[144]}
  2556.2 {dc_wb_push_data[166] tag_wr_row[79]}
  2556.3 {dc_wb_push_data[230] tag_wr_row[57] tag_wr_row[147]}
  2556.4 {dc_wb_push_data[32] dc_wb_push_data[64] tag_wr_row[67]}
  2556.5 {dc_wb_push_data[96] dc_wb_push_data[122] tag_wr_row[69] tag_wr_row[96] tag_wr_row[106]}
  2556.6 {dc_wb_push_data[250] tag_wr_row[45] tag_wr_row[128] tag_wr_row[139]}
  2556.7 {tag_wr_row[95] tag_wr_row[134]}
  2556.8 {dc_wb_push_data[38]}
  2556.9 {dc_wb_push_data[132]}
  2557.0 {dc_wb_push_data[102] tag_wr_row[64] tag_wr_row[75] tag_wr_row[97]}
  2557.1 {dc_wb_push_data[160] tag_wr_row[42] tag_wr_row[91] tag_wr_row[119]}
  2557.2 {dc_wb_push_data[224] tag_wr_row[74] tag_wr_row[100]}
  2557.3 {tag_wr_row[126]}
  2557.5 {tag_wr_row[52] tag_wr_row[83]}
  2557.6 {dc_wb_push_data[24] tag_wr_row[63] tag_wr_row[105]}
  2557.7 {tag_wr_row[61] tag_wr_row[94]}
  2557.9 {tag_wr_row[56]}
  2558.2 {tag_wr_row[54] tag_wr_row[70]}
  2558.3 {dc_wb_push_data[55] tag_wr_row[58]}
  2558.4 {dc_wb_push_data[190]}
  2558.5 {dc_wb_push_data[183]}
  2558.7 {tag_wr_row[59]}
  2558.9 {tag_wr_row[50]}
  2559.0 {dc_wb_push_data[119]}
  2559.1 {dc_wb_push_data[130]}
  2559.2 {dc_wb_push_data[247]}
  2559.3 {dc_wb_push_data[194]}
  2559.4 {dc_wb_push_data[98]}
  2560.0 {dc_wb_push_data[34]}
  2560.9 {dc_wb_push_data[192]}
  2561.0 {dc_wb_push_data[128]}
  2561.4 {dc_wb_push_data[39]}
  2562.0 {dc_wb_push_data[187]}
  2562.1 {dc_wb_push_data[167]}
  2562.7 {dc_wb_push_data[251]}
  2563.5 {dc_wb_push_set[6]}
  2564.0 {dc_wb_push_set[5]}
  2564.5 {dc_wb_push_data[226]}
  2564.8 {dc_wb_push_set[1]}
  2565.1 {dc_wb_push_data[162]}
  2566.0 {dc_wb_push_set[2] dc_wb_push_way[1]}
  2566.9 {core_rsp_beat}
  2567.7 {mshr_inst_done_idx[3]}
  2567.9 {mshr_tgt_park_idx[2]}
  2568.4 {dc_wb_push_way[0] mshr_inst_done_idx[1]}
  2568.6 {mshr_line_lost_idx[1]}
  2568.9 {mshr_alloc_idx[3]}
  2569.4 {dc_wb_push_set[3]}
  2569.6 {mshr_inst_done_idx[0]}
  2569.9 {dc_wb_push_set[0]}
  2570.0 {dc_wb_push_set[4]}
  2570.1 {core_rsp_reserve[0] mshr_line_lost_idx[0]}
  2570.5 {mshr_tgt_park_idx[1]}
  2570.8 {mshr_alloc_idx[1]}
  2570.9 {mshr_line_lost_idx[2]}
  2571.3 {mshr_line_lost_idx[3]}
  2572.6 {mshr_tgt_park_idx[0]}
  2574.9 {mshr_tgt_park_idx[3]}
  2575.9 {mshr_alloc_idx[2]}
  2576.2 {mshr_tgt_park_join}
  2580.2 {dc_wb_push_beat}
  2581.1 {mshr_inst_done_idx[2]}
  2581.5 {core_rsp_reserve[1]}
  2582.6 {mshr_alloc_idx[0]}
}

set unit_input_budgets(jl2_tag_array) {
  219.1 {wr_row[50]}
  219.3 {wr_row[59]}
  219.7 {wr_row[58]}
  219.8 {wr_row[54] wr_row[70]}
  220.1 {wr_row[56]}
  220.3 {wr_row[61] wr_row[94]}
  220.4 {wr_row[63] wr_row[105]}
  220.5 {wr_row[52] wr_row[83]}
  220.7 {wr_row[126]}
  220.8 {wr_row[74] wr_row[100]}
  220.9 {wr_row[42] wr_row[91] wr_row[119]}
  221.0 {wr_row[64] wr_row[75] wr_row[97]}
  221.3 {wr_row[95] wr_row[134]}
  221.4 {wr_row[45] wr_row[128] wr_row[139]}
  221.5 {wr_row[69] wr_row[96] wr_row[106]}
  221.6 {wr_row[67]}
  221.7 {wr_row[57] wr_row[147]}
  221.8 {wr_row[79]}
  221.9 {wr_row[138] wr_row[144]}
  222.0 {wr_row[65] wr_row[82]}
  222.1 {wr_row[68] wr_row[73] wr_row[104] wr_row[133]}
  222.2 {wr_row[5] wr_row[55] wr_row[102] wr_row[107]}
  222.4 {wr_row[11] wr_row[130]}
  222.5 {wr_row[142]}
  222.6 {wr_row[98] wr_row[132] wr_row[136]}
  222.7 {wr_row[113]}
  222.8 {wr_row[23] wr_row[48] wr_row[111]}
  222.9 {wr_row[21] wr_row[35] wr_row[101]}
  223.1 {wr_row[120] wr_row[131]}
  223.2 {wr_row[26] wr_row[44] wr_row[137]}
  223.3 {wr_row[47] wr_row[85] wr_row[92] wr_row[140]}
  223.4 {wr_row[103]}
  223.5 {wr_row[28] wr_row[37]}
  223.6 {wr_row[146]}
  223.7 {wr_row[22] wr_row[72] wr_row[122]}
  223.8 {wr_row[145] wr_row[150]}
  224.0 {wr_row[30] wr_row[33] wr_row[84]}
  224.2 {wr_row[4] wr_row[27]}
  224.3 {wr_row[99]}
  224.4 {wr_row[62] wr_row[135]}
  224.5 {wr_row[112]}
  224.6 {wr_row[20]}
  224.7 {wr_row[6]}
  224.8 {wr_row[13] wr_row[141]}
  224.9 {wr_row[14] wr_row[109] wr_row[123]}
  225.2 {wr_row[3]}
  225.3 {wr_row[12] wr_row[29]}
  225.4 {wr_row[18] wr_row[121]}
  225.7 {wr_row[88]}
  225.9 {wr_row[46] wr_row[127]}
  226.0 {wr_row[15] wr_row[148]}
  226.2 {wr_row[49]}
  226.3 {wr_row[125]}
  226.4 {wr_row[31]}
  226.5 {wr_row[36]}
  226.7 {wr_row[41] wr_row[129]}
  227.0 {wr_row[32]}
  227.7 {wr_row[34]}
  227.8 {wr_row[10]}
  228.0 {wr_row[87] wr_row[110]}
  228.1 {wr_row[9]}
  228.2 {wr_row[43]}
  228.3 {wr_row[86]}
  228.4 {wr_row[60]}
  228.6 {wr_row[7]}
  228.8 {wr_row[90]}
  229.6 {wr_row[80]}
  229.9 {wr_row[151]}
  230.1 {wr_row[149]}
  230.2 {wr_row[93]}
  230.3 {wr_row[53]}
  230.4 {wr_row[89]}
  230.5 {wr_row[66]}
  231.5 {wr_row[25]}
  231.7 {wr_row[8]}
  232.1 {wr_row[118]}
  232.3 {wr_row[124]}
  233.7 {wr_row[17]}
  233.9 {wr_row[24]}
  248.8 {wr_row[117]}
  249.0 {wr_row[143]}
  254.5 {wr_row[77] wr_row[78]}
  255.3 {wr_row[76]}
  256.1 {wr_row[38]}
  256.4 {wr_row[39] wr_row[116]}
  256.5 {wr_row[40]}
  256.8 {wr_row[115]}
  257.0 {wr_row[114]}
  258.1 {wr_row[0] wr_row[1]}
  258.6 {wr_row[2]}
  271.6 {wr_row[81]}
  271.7 {wr_row[108]}
  273.2 {wr_row[71]}
  273.3 {wr_row[51]}
  274.2 {wr_row[19]}
  274.4 {wr_row[16]}
  446.1 {wr_set[5]}
  446.7 {wr_set[3]}
  447.3 {wr_set[6]}
  447.8 {wr_set[2]}
  459.8 {wr_set[0]}
  461.0 {wr_set[4]}
  462.1 {wr_set[1]}
  1127.2 {wr_en}
  1427.3 {core_rd_en}
  1947.6 {core_rd_set[0] core_rd_set[1] core_rd_set[3] core_rd_set[5]}
  1967.3 {core_rd_set[4]}
  1967.9 {core_rd_set[2] core_rd_set[6]}
  2457.7 {snp_rd_en}
  2470.1 {snp_rd_set[3]}
  2483.5 {snp_rd_set[0] snp_rd_set[1] snp_rd_set[2] snp_rd_set[4] snp_rd_set[5] snp_rd_set[6]}
}

set unit_output_budgets(jl2_tag_array) {
  2069.7 {snp_rd_row[76]}
  2072.5 {snp_rd_row[114]}
  2072.9 {snp_rd_row[131]}
  2073.0 {snp_rd_row[38] snp_rd_row[133]}
  2076.5 {snp_rd_row[78]}
  2076.6 {snp_rd_row[0]}
  2076.9 {snp_rd_row[77]}
  2077.9 {snp_rd_row[71]}
  2078.0 {snp_rd_row[49]}
  2078.5 {snp_rd_row[147]}
  2078.7 {snp_rd_row[42]}
  2078.8 {snp_rd_row[138]}
  2079.3 {snp_rd_row[30]}
  2079.9 {snp_rd_row[119]}
  2080.1 {snp_rd_row[55]}
  2080.2 {snp_rd_row[54]}
  2080.5 {snp_rd_row[7] snp_rd_row[127]}
  2080.6 {snp_rd_row[47]}
  2080.8 {snp_rd_row[17]}
  2081.0 {snp_rd_row[11]}
  2081.6 {snp_rd_row[61] snp_rd_row[123]}
  2081.8 {snp_rd_row[113]}
  2081.9 {snp_rd_row[31]}
  2082.2 {snp_rd_row[81]}
  2082.6 {snp_rd_row[89]}
  2083.0 {snp_rd_row[95]}
  2083.3 {snp_rd_row[40]}
  2083.6 {snp_rd_row[39] snp_rd_row[80]}
  2083.7 {snp_rd_row[12] snp_rd_row[36] snp_rd_row[69] snp_rd_row[120]}
  2083.8 {snp_rd_row[2] snp_rd_row[44] snp_rd_row[116]}
  2084.1 {snp_rd_row[1] snp_rd_row[115]}
  2084.3 {snp_rd_row[15] snp_rd_row[107] snp_rd_row[132]}
  2084.5 {snp_rd_row[48]}
  2084.9 {snp_rd_row[118]}
  2085.4 {core_rd_row[124]}
  2085.6 {snp_rd_row[146]}
  2085.7 {snp_rd_row[86]}
  2085.8 {snp_rd_row[6] snp_rd_row[68]}
  2085.9 {core_rd_row[118]}
  2087.2 {snp_rd_row[33]}
  2087.4 {snp_rd_row[140]}
  2087.5 {core_rd_row[24]}
  2087.6 {snp_rd_row[74]}
  2088.0 {core_rd_row[17] snp_rd_row[139]}
  2088.1 {snp_rd_row[43]}
  2088.2 {snp_rd_row[21]}
  2089.8 {core_rd_row[16] core_rd_row[66]}
  2090.1 {core_rd_row[19]}
  2090.3 {core_rd_row[89]}
  2090.4 {core_rd_row[53]}
  2090.8 {core_rd_row[93] core_rd_row[143] snp_rd_row[24]}
  2090.9 {core_rd_row[149]}
  2091.1 {core_rd_row[117]}
  2091.4 {core_rd_row[151]}
  2091.9 {core_rd_row[51]}
  2092.2 {core_rd_row[71]}
  2092.6 {core_rd_row[0]}
  2092.8 {core_rd_row[2]}
  2092.9 {snp_rd_row[8]}
  2093.0 {core_rd_row[8]}
  2093.5 {core_rd_row[25]}
  2094.3 {core_rd_row[1] snp_rd_row[25] snp_rd_row[129]}
  2094.4 {snp_rd_row[3] snp_rd_row[10]}
  2094.7 {snp_rd_row[16]}
  2095.1 {core_rd_row[108] core_rd_row[114] snp_rd_row[91]}
  2095.2 {core_rd_row[60]}
  2095.4 {core_rd_row[81] snp_rd_row[65]}
  2095.6 {snp_rd_row[111]}
  2095.7 {snp_rd_row[32] snp_rd_row[141]}
  2095.8 {core_rd_row[43] snp_rd_row[53]}
  2096.2 {core_rd_row[87] snp_rd_row[29] snp_rd_row[121]}
  2096.3 {snp_rd_row[45]}
  2097.1 {snp_rd_row[35]}
  2097.3 {core_rd_row[115] snp_rd_row[122]}
  2097.5 {snp_rd_row[9] snp_rd_row[79] snp_rd_row[117]}
  2097.6 {core_rd_row[116]}
  2097.7 {snp_rd_row[106]}
  2097.9 {snp_rd_row[22]}
  2098.1 {snp_rd_row[46]}
  2098.3 {core_rd_row[80]}
  2098.4 {snp_rd_row[4]}
  2098.5 {snp_rd_row[41]}
  2098.8 {snp_rd_row[57]}
  2099.0 {snp_rd_row[58] snp_rd_row[105]}
  2099.3 {snp_rd_row[103]}
  2099.8 {snp_rd_row[84] snp_rd_row[142]}
  2099.9 {core_rd_row[78] snp_rd_row[27]}
  2100.2 {core_rd_row[77]}
  2100.3 {snp_rd_row[99]}
  2100.5 {snp_rd_row[5] snp_rd_row[62]}
  2100.9 {snp_rd_row[28]}
  2101.2 {core_rd_row[76] snp_rd_row[104] snp_rd_row[150]}
  2101.4 {snp_rd_row[64]}
  2101.5 {snp_rd_row[102]}
  2101.6 {snp_rd_row[151]}
  2101.8 {snp_rd_row[50]}
  2101.9 {snp_rd_row[143]}
  2102.0 {snp_rd_row[73]}
  2102.1 {snp_rd_row[67]}
  2102.2 {snp_rd_row[66] snp_rd_row[136]}
  2102.3 {snp_rd_row[130]}
  2102.4 {snp_rd_row[60]}
  2102.5 {snp_rd_row[63] snp_rd_row[126]}
  2102.8 {snp_rd_row[128]}
  2103.0 {snp_rd_row[82]}
  2103.1 {snp_rd_row[87] snp_rd_row[125] snp_rd_row[149]}
  2103.3 {snp_rd_row[52] snp_rd_row[97]}
  2103.4 {snp_rd_row[134]}
  2103.5 {snp_rd_row[59]}
  2103.7 {snp_rd_row[135]}
  2103.9 {snp_rd_row[75]}
  2104.4 {snp_rd_row[51] snp_rd_row[148]}
  2104.5 {snp_rd_row[88]}
  2104.7 {snp_rd_row[14]}
  2104.8 {snp_rd_row[94]}
  2104.9 {snp_rd_row[144]}
  2105.0 {snp_rd_row[124]}
  2105.1 {snp_rd_row[72] snp_rd_row[96]}
  2106.0 {core_rd_row[40]}
  2106.4 {snp_rd_row[83] snp_rd_row[101]}
  2106.9 {core_rd_row[39]}
  2107.7 {core_rd_row[38]}
  2108.1 {snp_rd_row[70] snp_rd_row[137]}
  2108.5 {snp_rd_row[145]}
  2108.7 {snp_rd_row[56]}
  2109.2 {snp_rd_row[93]}
  2109.8 {core_rd_row[129]}
  2109.9 {core_rd_row[41] snp_rd_row[100]}
  2110.0 {snp_rd_row[92]}
  2110.9 {snp_rd_row[19]}
  2111.0 {core_rd_row[125]}
  2111.1 {core_rd_row[49]}
  2111.2 {core_rd_row[90]}
  2111.7 {core_rd_row[148] snp_rd_row[37]}
  2111.8 {core_rd_row[7] core_rd_row[46]}
  2112.0 {core_rd_row[127]}
  2112.4 {core_rd_row[86] snp_rd_row[110]}
  2112.5 {snp_rd_row[98]}
  2113.0 {core_rd_row[9]}
  2113.1 {core_rd_row[110]}
  2113.2 {core_rd_row[121]}
  2113.3 {snp_rd_row[13]}
  2113.4 {snp_rd_row[20]}
  2113.7 {core_rd_row[10] snp_rd_row[112]}
  2114.0 {core_rd_row[34]}
  2114.3 {core_rd_row[123]}
  2114.6 {snp_rd_row[34]}
  2114.7 {core_rd_row[141]}
  2115.1 {snp_rd_row[26]}
  2115.5 {core_rd_row[62] core_rd_row[135]}
  2115.7 {core_rd_row[32]}
  2116.4 {snp_rd_row[18]}
  2116.8 {core_rd_row[36]}
  2116.9 {snp_rd_row[23]}
  2117.1 {core_rd_row[31] core_rd_row[150]}
  2117.2 {core_rd_row[72] core_rd_row[145]}
  2117.3 {core_rd_row[122]}
  2117.7 {core_rd_row[146]}
  2118.0 {core_rd_row[15]}
  2118.3 {snp_rd_row[109]}
  2118.4 {core_rd_row[47] core_rd_row[140]}
  2118.7 {core_rd_row[44] core_rd_row[137]}
  2118.8 {core_rd_row[88]}
  2118.9 {core_rd_row[120]}
  2119.0 {core_rd_row[131]}
  2119.5 {core_rd_row[48]}
  2119.6 {core_rd_row[18]}
  2119.7 {core_rd_row[12] core_rd_row[29]}
  2119.9 {snp_rd_row[108]}
  2120.1 {core_rd_row[3] core_rd_row[132] core_rd_row[136]}
  2120.4 {core_rd_row[142]}
  2120.5 {core_rd_row[130]}
  2120.6 {core_rd_row[109]}
  2120.8 {core_rd_row[14]}
  2121.1 {core_rd_row[13] core_rd_row[55] snp_rd_row[90]}
  2121.3 {core_rd_row[6] core_rd_row[68]}
  2121.4 {core_rd_row[73] core_rd_row[133]}
  2121.5 {core_rd_row[20]}
  2121.7 {core_rd_row[65] core_rd_row[112] snp_rd_row[85]}
  2121.8 {core_rd_row[138]}
  2121.9 {core_rd_row[144]}
  2122.1 {core_rd_row[99]}
  2122.3 {core_rd_row[79]}
  2122.4 {core_rd_row[4] core_rd_row[57] core_rd_row[147]}
  2122.6 {core_rd_row[27]}
  2122.7 {core_rd_row[67]}
  2122.8 {core_rd_row[84]}
  2122.9 {core_rd_row[30] core_rd_row[69]}
  2123.0 {core_rd_row[33]}
  2123.1 {core_rd_row[45]}
  2123.2 {core_rd_row[128] core_rd_row[139]}
  2123.5 {core_rd_row[134]}
  2123.8 {core_rd_row[22]}
  2124.0 {core_rd_row[75]}
  2124.1 {core_rd_row[64]}
  2124.2 {core_rd_row[28] core_rd_row[37]}
  2124.4 {core_rd_row[42] core_rd_row[103] core_rd_row[119]}
  2124.5 {core_rd_row[74] core_rd_row[85]}
  2124.6 {core_rd_row[92]}
  2124.8 {core_rd_row[26]}
  2125.0 {core_rd_row[126]}
  2125.4 {core_rd_row[52]}
  2125.6 {core_rd_row[35] core_rd_row[101]}
  2125.7 {core_rd_row[21] core_rd_row[63]}
  2125.8 {core_rd_row[23] core_rd_row[61]}
  2125.9 {core_rd_row[105]}
  2126.0 {core_rd_row[111]}
  2126.2 {core_rd_row[113]}
  2126.3 {core_rd_row[56] core_rd_row[98]}
  2126.8 {core_rd_row[11]}
  2127.1 {core_rd_row[54]}
  2127.2 {core_rd_row[70]}
  2127.3 {core_rd_row[5] core_rd_row[107]}
  2127.4 {core_rd_row[102]}
  2127.5 {core_rd_row[58]}
  2127.6 {core_rd_row[104]}
  2127.7 {core_rd_row[82]}
  2128.3 {core_rd_row[59]}
  2128.9 {core_rd_row[50]}
  2129.0 {core_rd_row[96] core_rd_row[106]}
  2129.6 {core_rd_row[95]}
  2130.3 {core_rd_row[97]}
  2130.4 {core_rd_row[91]}
  2130.8 {core_rd_row[100]}
  2131.5 {core_rd_row[83]}
  2132.1 {core_rd_row[94]}
  2528.7 {init_done}
}

set unit_input_budgets(jl2_data_ctrl) {
  197.8 {wb_push_beat}
  208.0 {wb_push_set[4]}
  208.1 {wb_push_set[0]}
  208.6 {wb_push_set[3]}
  209.6 {wb_push_way[0]}
  212.0 {wb_push_set[2] wb_push_way[1]}
  212.9 {wb_push_data[162]}
  213.2 {wb_push_set[1]}
  213.5 {wb_push_data[226]}
  214.0 {wb_push_set[5]}
  214.5 {wb_push_set[6]}
  215.3 {wb_push_data[251]}
  215.9 {wb_push_data[167]}
  216.0 {wb_push_data[187]}
  216.6 {wb_push_data[39]}
  217.0 {wb_push_data[128]}
  217.1 {wb_push_data[192]}
  218.0 {wb_push_data[34]}
  218.6 {wb_push_data[98]}
  218.7 {wb_push_data[194]}
  218.8 {wb_push_data[247]}
  218.9 {wb_push_data[130]}
  219.0 {wb_push_data[119]}
  219.5 {wb_push_data[183]}
  219.6 {wb_push_data[190]}
  219.7 {wb_push_data[55]}
  220.4 {wb_push_data[24]}
  220.8 {wb_push_data[224]}
  220.9 {wb_push_data[160]}
  221.0 {wb_push_data[102]}
  221.1 {wb_push_data[132]}
  221.2 {wb_push_data[38]}
  221.4 {wb_push_data[250]}
  221.5 {wb_push_data[96] wb_push_data[122]}
  221.6 {wb_push_data[32] wb_push_data[64]}
  221.7 {wb_push_data[230]}
  221.8 {wb_push_data[166]}
  222.1 {wb_push_data[186]}
  222.5 {wb_push_data[238]}
  223.2 {wb_push_data[174]}
  224.3 {wb_push_data[113]}
  224.9 {wb_push_data[117]}
  225.0 {wb_push_data[136]}
  225.3 {wb_push_data[126]}
  225.6 {wb_push_data[53]}
  225.7 {wb_push_data[254]}
  226.0 {wb_push_data[22] wb_push_data[109] wb_push_data[218]}
  226.1 {wb_push_data[97]}
  226.3 {wb_push_data[66] wb_push_data[106]}
  226.4 {wb_push_data[253]}
  226.6 {wb_push_data[123]}
  226.7 {wb_push_data[45] wb_push_data[225]}
  227.0 {wb_push_data[42]}
  227.1 {wb_push_data[189] wb_push_data[217]}
  227.2 {wb_push_data[59] wb_push_data[89]}
  227.8 {wb_push_data[153] wb_push_data[231]}
  227.9 {wb_push_data[25]}
  228.2 {wb_push_data[248]}
  228.4 {wb_push_data[223]}
  228.5 {wb_push_data[95] wb_push_data[120]}
  228.6 {wb_push_data[2] wb_push_data[103]}
  229.0 {wb_push_data[159] wb_push_data[184]}
  229.1 {wb_push_data[31]}
  229.9 {wb_push_data[232]}
  230.1 {wb_push_data[193]}
  230.2 {wb_push_data[104]}
  230.3 {wb_push_data[3] wb_push_data[72] wb_push_data[129]}
  230.7 {wb_push_data[168]}
  230.8 {wb_push_data[234]}
  230.9 {wb_push_data[112]}
  231.0 {wb_push_data[8] wb_push_data[40]}
  231.4 {wb_push_data[144]}
  231.5 {wb_push_data[170]}
  231.8 {wb_push_data[80]}
  232.4 {wb_push_data[219]}
  232.6 {wb_push_data[91]}
  233.2 {wb_push_data[155]}
  233.4 {wb_push_data[27] wb_push_data[161]}
  233.5 {wb_push_data[220]}
  233.6 {wb_push_data[92]}
  233.7 {wb_push_data[239]}
  233.8 {wb_push_data[1]}
  233.9 {wb_push_data[111]}
  234.1 {wb_push_data[202]}
  234.2 {wb_push_data[65] wb_push_data[156]}
  234.3 {wb_push_data[74]}
  234.4 {wb_push_data[28]}
  234.5 {wb_push_data[110]}
  234.6 {wb_push_data[99]}
  234.8 {wb_push_data[62]}
  234.9 {wb_push_data[210]}
  235.0 {wb_push_data[138] wb_push_data[163] wb_push_data[242]}
  235.1 {wb_push_data[10]}
  235.2 {wb_push_data[35] wb_push_data[82] wb_push_data[114]}
  235.3 {wb_push_data[46] wb_push_data[79] wb_push_data[207]}
  235.5 {wb_push_data[227]}
  235.6 {wb_push_data[146] wb_push_data[178]}
  235.7 {wb_push_data[78]}
  235.8 {wb_push_data[18] wb_push_data[50]}
  235.9 {wb_push_data[0] wb_push_data[221]}
  236.1 {wb_push_data[206]}
  236.2 {wb_push_data[14]}
  236.6 {wb_push_data[142]}
  236.7 {wb_push_data[157] wb_push_data[222]}
  237.2 {wb_push_data[246]}
  237.3 {wb_push_data[118]}
  237.7 {wb_push_data[86] wb_push_data[245]}
  237.8 {wb_push_data[131] wb_push_data[214]}
  237.9 {wb_push_data[182]}
  238.0 {wb_push_data[195]}
  238.1 {wb_push_data[54]}
  238.5 {wb_push_data[181]}
  238.7 {wb_push_data[150]}
  240.6 {wb_push_data[204]}
  242.1 {wb_push_data[198]}
  242.2 {wb_push_data[70]}
  242.9 {wb_push_data[134]}
  243.0 {wb_push_data[6]}
  244.0 {wb_push_data[125]}
  244.9 {wb_push_data[61]}
  245.0 {wb_push_data[85]}
  245.6 {wb_push_data[209]}
  245.7 {wb_push_data[140]}
  246.1 {wb_push_data[145] wb_push_data[172]}
  246.3 {wb_push_data[81]}
  247.1 {wb_push_data[17]}
  247.7 {wb_push_data[197]}
  247.9 {wb_push_data[101]}
  248.0 {wb_push_data[133]}
  248.5 {wb_push_data[75]}
  248.7 {wb_push_data[37]}
  248.8 {wb_push_data[11]}
  249.0 {wb_push_data[63]}
  249.3 {wb_push_data[58]}
  249.5 {wb_push_data[44] wb_push_data[108] wb_push_data[191]}
  249.6 {wb_push_data[215]}
  249.9 {wb_push_data[127]}
  250.1 {wb_push_data[87]}
  250.4 {wb_push_data[255]}
  250.5 {wb_push_data[93]}
  250.9 {wb_push_data[76]}
  251.1 {wb_push_data[151]}
  251.3 {wb_push_data[12]}
  251.4 {wb_push_data[29]}
  251.6 {wb_push_data[23]}
  251.7 {wb_push_data[252]}
  251.8 {wb_push_data[199]}
  252.4 {wb_push_data[49]}
  252.5 {wb_push_data[71] wb_push_data[201]}
  252.6 {wb_push_data[236]}
  252.7 {wb_push_data[135]}
  252.8 {wb_push_data[188]}
  253.0 {wb_push_data[229]}
  253.1 {wb_push_data[137]}
  253.2 {wb_push_data[5]}
  253.4 {wb_push_data[7] wb_push_data[69]}
  253.6 {wb_push_data[21]}
  253.7 {wb_push_data[165]}
  253.9 {wb_push_data[26]}
  254.1 {wb_push_data[90]}
  254.4 {wb_push_data[154]}
  255.4 {wb_push_data[149]}
  255.7 {wb_push_data[212]}
  255.9 {wb_push_data[169]}
  256.3 {wb_push_data[84] wb_push_data[124]}
  256.6 {wb_push_data[148]}
  256.8 {wb_push_data[177]}
  256.9 {wb_push_data[20]}
  257.1 {wb_push_data[60] wb_push_data[241]}
  257.2 {wb_push_data[196]}
  257.7 {wb_push_data[56]}
  258.2 {wb_push_data[179]}
  258.4 {wb_push_data[51] wb_push_data[176]}
  258.5 {wb_push_data[240] wb_push_data[243]}
  258.6 {wb_push_data[115]}
  258.7 {wb_push_data[121]}
  258.8 {wb_push_data[48] wb_push_data[249]}
  259.1 {wb_push_data[33]}
  259.3 {wb_push_data[67]}
  259.4 {wb_push_data[105] wb_push_data[147] wb_push_data[164]}
  259.5 {wb_push_data[19] wb_push_data[83]}
  259.6 {wb_push_data[211]}
  259.7 {wb_push_data[57] wb_push_data[185]}
  259.8 {wb_push_data[100]}
  260.2 {wb_push_data[139] wb_push_data[228]}
  260.4 {wb_push_data[16] wb_push_data[203]}
  260.5 {wb_push_data[208]}
  260.6 {wb_push_data[36]}
  260.9 {wb_push_data[88] wb_push_data[216]}
  261.0 {wb_push_data[152]}
  262.3 {wb_push_data[4]}
  262.7 {wb_push_data[52]}
  262.8 {wb_push_data[180]}
  263.1 {wb_push_data[47] wb_push_data[116] wb_push_data[175]}
  263.2 {wb_push_data[244]}
  263.6 {wb_push_data[68]}
  263.7 {wb_push_data[200]}
  265.1 {wb_push_data[15]}
  265.2 {wb_push_data[143]}
  266.7 {wb_push_data[171]}
  267.0 {wb_push_data[107] wb_push_data[173] wb_push_data[235]}
  267.2 {wb_push_data[43]}
  267.4 {wb_push_data[237]}
  268.0 {wb_push_data[213]}
  268.1 {wb_push_data[233]}
  268.6 {wb_push_data[30]}
  269.3 {wb_push_data[13] wb_push_data[141]}
  269.4 {wb_push_data[77]}
  269.6 {wb_push_data[205]}
  271.4 {wb_push_data[41]}
  273.2 {wb_push_data[73]}
  273.4 {wb_push_data[9]}
  277.7 {wr_way[1]}
  278.7 {wb_push_data[94]}
  283.6 {wb_push_data[158]}
  301.2 {wr_way[0]}
  329.9 {rd_bank_set[27]}
  383.1 {rd_set[0]}
  383.6 {rd_set[3]}
  384.4 {rd_set[6]}
  384.9 {rd_set[2]}
  385.0 {rd_set[5] rd_way[0]}
  386.2 {rd_way[1]}
  388.2 {rd_set[4]}
  388.4 {rd_set[1]}
  479.7 {wb_kill_set[0]}
  480.4 {wb_kill_set[3]}
  481.4 {wb_kill_set[6]}
  481.9 {wb_kill_set[2]}
  482.1 {wb_kill_set[5]}
  486.0 {wb_kill_set[4]}
  510.6 {wb_kill_set[1]}
  551.5 {wr_set[0]}
  568.3 {rd_bank_way[6]}
  569.1 {rd_bank_way[7]}
  756.0 {wb_kill_way[0]}
  757.0 {wb_kill_way[1]}
  808.5 {rd_bank_set[6] rd_bank_set[13] rd_bank_set[20]}
  885.0 {wr_set[6]}
  976.7 {wb_kill_valid}
  999.8 {wr_set[1] wr_set[2] wr_set[3] wr_set[4] wr_set[5]}
  1091.3 {wr_en[0]}
  1192.9 {wr_en[1]}
  1254.3 {wb_push_valid}
  1365.4 {rd_en[0]}
  1391.9 {rd_en[1]}
  1917.8 {rd_bank_set[1] rd_bank_set[2] rd_bank_set[3] rd_bank_set[4] rd_bank_set[5] rd_bank_set[8] rd_bank_set[9] rd_bank_set[10] rd_bank_set[11] rd_bank_set[12] rd_bank_set[15] rd_bank_set[16] rd_bank_set[17] rd_bank_set[18] rd_bank_set[19] rd_bank_way[0] rd_bank_way[1] rd_bank_way[2] rd_bank_way[3] rd_bank_way[4] rd_bank_way[5]}
  1998.6 {wr_data[*]}
  2165.6 {rd_bank_set[26]}
  2170.6 {rd_bank_set[23] rd_bank_set[24] rd_bank_set[25]}
  2170.7 {rd_bank_set[22]}
}

set unit_output_budgets(jl2_data_ctrl) {
  1837.5 {rd_data0[158]}
  1844.2 {rd_data1[158]}
  1855.4 {rd_data0[94]}
  1856.0 {rd_data1[29]}
  1856.3 {rd_data1[157]}
  1856.9 {rd_data1[93]}
  1857.1 {rd_data0[29]}
  1857.3 {rd_data1[221]}
  1858.7 {rd_data0[30]}
  1858.9 {rd_data1[94]}
  1859.4 {rd_data0[93]}
  1859.7 {rd_data1[30]}
  1868.5 {rd_data1[62]}
  1868.7 {rd_data0[189]}
  1869.7 {rd_data1[126]}
  1870.0 {rd_data0[62]}
  1870.9 {rd_data1[254]}
  1871.1 {rd_data0[222]}
  1871.4 {rd_data1[222]}
  1871.6 {rd_data0[253]}
  1872.0 {rd_data0[203]}
  1872.8 {rd_data0[139]}
  1873.7 {rd_data1[61]}
  1874.5 {rd_data0[61] rd_data1[125]}
  1875.8 {rd_data0[4]}
  1876.2 {rd_data0[68]}
  1876.9 {rd_data0[125]}
  1878.1 {rd_data1[6]}
  1878.6 {rd_data0[6]}
  1878.8 {rd_data1[134]}
  1879.0 {rd_data0[134]}
  1879.2 {rd_data1[70]}
  1879.3 {rd_data1[198]}
  1879.6 {rd_data1[190]}
  1880.9 {rd_data0[70]}
  1881.3 {rd_data0[198]}
  1883.6 {rd_data1[236]}
  1884.0 {rd_data1[141]}
  1884.4 {rd_data0[141]}
  1884.5 {rd_data1[196]}
  1884.6 {rd_data0[161]}
  1884.8 {rd_data1[205]}
  1884.9 {rd_data1[161]}
  1885.0 {rd_data1[13]}
  1885.2 {rd_data1[129]}
  1885.4 {rd_data0[13]}
  1885.6 {rd_data0[66]}
  1885.9 {rd_data1[77]}
  1886.8 {rd_data0[205]}
  1887.5 {rd_data1[107] rd_data1[171]}
  1887.6 {rd_data0[77] rd_data1[193]}
  1887.8 {rd_data0[171]}
  1887.9 {rd_data0[107]}
  1888.4 {rd_data1[43] rd_data1[235]}
  1888.9 {rd_data1[21]}
  1889.3 {rd_data1[173]}
  1889.8 {rd_data0[235]}
  1890.1 {rd_data0[43]}
  1890.2 {rd_data0[173]}
  1890.3 {rd_data1[150] rd_data1[237]}
  1890.6 {rd_data1[181]}
  1890.9 {rd_data0[9] rd_data1[2]}
  1891.1 {rd_data0[11]}
  1891.2 {rd_data0[150]}
  1891.3 {rd_data1[214]}
  1891.5 {rd_data0[195]}
  1891.6 {rd_data1[86] rd_data1[195] rd_data1[245]}
  1891.7 {rd_data1[54]}
  1891.8 {rd_data0[181]}
  1891.9 {rd_data0[73] rd_data0[75]}
  1892.0 {rd_data0[131] rd_data1[4]}
  1892.1 {rd_data0[237] rd_data1[9] rd_data1[131]}
  1892.5 {rd_data0[54] rd_data1[182]}
  1892.6 {rd_data1[118]}
  1892.8 {rd_data1[1]}
  1892.9 {rd_data0[182] rd_data1[65]}
  1893.0 {rd_data1[73]}
  1893.1 {rd_data0[214]}
  1893.3 {rd_data1[246]}
  1893.6 {rd_data0[86]}
  1893.7 {rd_data0[245]}
  1894.2 {rd_data1[33]}
  1894.5 {rd_data0[118] rd_data1[200]}
  1894.6 {rd_data0[246]}
  1894.9 {rd_data0[41]}
  1895.1 {rd_data0[33]}
  1895.2 {rd_data1[116] rd_data1[149]}
  1895.7 {rd_data0[244]}
  1895.9 {rd_data1[142]}
  1896.1 {rd_data0[142]}
  1896.3 {rd_data1[41]}
  1896.7 {rd_data1[206]}
  1896.9 {rd_data1[15] rd_data1[68]}
  1897.0 {rd_data1[14]}
  1897.1 {rd_data0[149]}
  1897.2 {rd_data0[14]}
  1897.3 {rd_data1[143]}
  1897.7 {rd_data0[15]}
  1897.8 {rd_data1[78] rd_data1[79]}
  1898.0 {rd_data1[18] rd_data1[50]}
  1898.1 {rd_data0[65] rd_data0[143] rd_data1[207]}
  1898.2 {rd_data0[50]}
  1898.3 {rd_data0[206]}
  1898.4 {rd_data0[18] rd_data1[0]}
  1898.6 {rd_data1[146] rd_data1[178]}
  1898.8 {rd_data0[178]}
  1898.9 {rd_data0[0] rd_data1[82] rd_data1[114] rd_data1[227]}
  1899.1 {rd_data0[146]}
  1899.3 {rd_data0[227] rd_data1[46] rd_data1[210]}
  1899.4 {rd_data0[78]}
  1899.5 {rd_data0[79] rd_data1[3] rd_data1[242]}
  1899.6 {rd_data1[10]}
  1899.8 {rd_data0[207]}
  1899.9 {rd_data1[35] rd_data1[163]}
  1900.2 {rd_data0[1] rd_data0[10] rd_data1[138]}
  1900.3 {rd_data1[64] rd_data1[110]}
  1900.4 {rd_data0[35] rd_data0[46] rd_data0[114] rd_data1[47]}
  1900.5 {rd_data0[3] rd_data1[74]}
  1900.6 {rd_data0[82] rd_data0[138]}
  1900.7 {rd_data0[242]}
  1900.8 {rd_data1[99]}
  1900.9 {rd_data0[129]}
  1901.0 {rd_data1[202]}
  1901.2 {rd_data0[47] rd_data1[175]}
  1901.3 {rd_data0[210] rd_data1[111]}
  1901.4 {rd_data0[163]}
  1901.5 {rd_data0[193]}
  1901.8 {rd_data0[196]}
  1901.9 {rd_data0[175]}
  1902.0 {rd_data1[28] rd_data1[239]}
  1902.3 {rd_data0[99]}
  1902.4 {rd_data0[105] rd_data0[137]}
  1902.5 {rd_data1[156]}
  1902.6 {rd_data0[74] rd_data0[110]}
  1902.9 {rd_data1[92] rd_data1[189]}
  1903.2 {rd_data0[202]}
  1903.3 {rd_data0[28] rd_data0[111] rd_data0[126] rd_data0[254]}
  1903.4 {rd_data0[201] rd_data0[213] rd_data1[45] rd_data1[220]}
  1903.5 {rd_data0[130] rd_data0[225]}
  1903.7 {rd_data0[156]}
  1903.9 {rd_data0[239] rd_data1[225]}
  1904.2 {rd_data0[97] rd_data1[109]}
  1904.3 {rd_data0[45] rd_data0[194]}
  1904.5 {rd_data1[105]}
  1904.8 {rd_data1[27]}
  1905.1 {rd_data0[92] rd_data1[233]}
  1905.2 {rd_data1[155]}
  1905.6 {rd_data0[220]}
  1905.7 {rd_data1[91]}
  1905.8 {rd_data0[27]}
  1905.9 {rd_data1[97] rd_data1[253]}
  1906.0 {rd_data1[22]}
  1906.1 {rd_data0[157] rd_data1[219]}
  1906.2 {rd_data0[22] rd_data0[155]}
  1906.3 {rd_data0[109] rd_data1[67]}
  1906.4 {rd_data1[213]}
  1906.5 {rd_data1[16] rd_data1[53] rd_data1[147]}
  1906.7 {rd_data0[233]}
  1906.9 {rd_data0[147]}
  1907.1 {rd_data0[67]}
  1907.2 {rd_data1[211]}
  1907.3 {rd_data0[16]}
  1907.4 {rd_data0[53] rd_data1[19] rd_data1[117]}
  1907.5 {rd_data1[80] rd_data1[208]}
  1907.8 {rd_data0[19]}
  1907.9 {rd_data0[91]}
  1908.1 {rd_data1[136]}
  1908.3 {rd_data0[208] rd_data0[221] rd_data1[83]}
  1908.4 {rd_data0[219] rd_data1[144]}
  1908.7 {rd_data1[179]}
  1909.0 {rd_data0[211] rd_data1[12]}
  1909.3 {rd_data0[136]}
  1909.4 {rd_data0[80] rd_data0[179] rd_data1[51]}
  1909.5 {rd_data0[117]}
  1909.6 {rd_data1[112] rd_data1[243]}
  1909.8 {rd_data0[83]}
  1909.9 {rd_data1[132] rd_data1[170]}
  1910.0 {rd_data1[76]}
  1910.2 {rd_data0[51]}
  1910.3 {rd_data1[115]}
  1910.4 {rd_data0[144] rd_data1[176]}
  1910.5 {rd_data0[170]}
  1910.8 {rd_data1[48] rd_data1[85] rd_data1[234]}
  1911.0 {rd_data0[176]}
  1911.3 {rd_data0[169]}
  1911.4 {rd_data0[243]}
  1911.6 {rd_data1[40]}
  1911.9 {rd_data1[240]}
  1912.0 {rd_data0[234]}
  1912.2 {rd_data0[48] rd_data0[112]}
  1912.3 {rd_data1[104]}
  1912.4 {rd_data0[40] rd_data0[115] rd_data1[168]}
  1912.7 {rd_data1[8]}
  1912.8 {rd_data0[240]}
  1912.9 {rd_data0[200]}
  1913.1 {rd_data0[132] rd_data0[168]}
  1913.3 {rd_data0[8] rd_data0[188] rd_data1[174] rd_data1[232]}
  1913.5 {rd_data1[72] rd_data1[169]}
  1914.0 {rd_data1[137]}
  1914.2 {rd_data0[174] rd_data1[177] rd_data1[238]}
  1914.3 {rd_data0[177] rd_data0[192]}
  1914.4 {rd_data0[104] rd_data0[180]}
  1914.6 {rd_data0[52] rd_data0[128] rd_data1[201]}
  1914.9 {rd_data0[116]}
  1915.0 {rd_data0[232] rd_data1[24]}
  1915.1 {rd_data1[241]}
  1915.2 {rd_data0[72]}
  1916.1 {rd_data0[238]}
  1916.2 {rd_data0[241] rd_data1[56]}
  1916.9 {rd_data0[56]}
  1917.0 {rd_data0[31] rd_data1[31] rd_data1[120]}
  1917.1 {rd_data0[36] rd_data1[184]}
  1917.3 {rd_data0[21] rd_data0[184] rd_data1[159]}
  1917.4 {rd_data0[159]}
  1917.7 {rd_data1[95]}
  1917.9 {rd_data0[224] rd_data1[244]}
  1918.0 {rd_data1[223] rd_data1[248]}
  1918.1 {rd_data1[166]}
  1918.2 {rd_data1[38]}
  1918.3 {rd_data0[166] rd_data1[180]}
  1918.4 {rd_data0[32] rd_data0[230] rd_data1[230]}
  1918.5 {rd_data0[226] rd_data1[102] rd_data1[103]}
  1918.6 {rd_data0[96] rd_data0[103] rd_data0[120] rd_data1[32] rd_data1[52]}
  1918.9 {rd_data1[203]}
  1919.0 {rd_data1[96]}
  1919.1 {rd_data0[95] rd_data0[100] rd_data0[252]}
  1919.2 {rd_data0[248]}
  1919.3 {rd_data0[20] rd_data0[231] rd_data1[139]}
  1919.4 {rd_data0[223]}
  1919.5 {rd_data0[88] rd_data0[152]}
  1919.6 {rd_data0[160]}
  1920.0 {rd_data0[164]}
  1920.2 {rd_data0[190]}
  1920.3 {rd_data0[38] rd_data0[216] rd_data1[25]}
  1920.5 {rd_data0[25]}
  1920.6 {rd_data0[102] rd_data1[231]}
  1920.7 {rd_data0[153] rd_data0[162] rd_data1[153]}
  1920.8 {rd_data0[84]}
  1920.9 {rd_data1[36]}
  1921.0 {rd_data0[148] rd_data1[160]}
  1921.2 {rd_data1[89] rd_data1[224]}
  1921.5 {rd_data1[217]}
  1921.6 {rd_data0[185] rd_data0[228]}
  1921.7 {rd_data0[57]}
  1921.8 {rd_data1[228]}
  1922.1 {rd_data1[60]}
  1922.3 {rd_data1[42]}
  1922.4 {rd_data1[59]}
  1922.5 {rd_data0[89] rd_data0[212] rd_data1[100]}
  1922.8 {rd_data0[217] rd_data1[188]}
  1922.9 {rd_data0[42]}
  1923.0 {rd_data0[59] rd_data1[26]}
  1923.1 {rd_data1[106]}
  1923.2 {rd_data1[123]}
  1923.4 {rd_data1[154]}
  1923.7 {rd_data1[90]}
  1923.8 {rd_data0[121] rd_data1[55] rd_data1[88]}
  1923.9 {rd_data0[26] rd_data1[164]}
  1924.1 {rd_data1[124]}
  1924.2 {rd_data1[152]}
  1924.3 {rd_data1[218]}
  1924.4 {rd_data0[154] rd_data1[183] rd_data1[216]}
  1924.6 {rd_data1[119]}
  1924.7 {rd_data0[55]}
  1924.8 {rd_data0[106] rd_data0[123]}
  1925.2 {rd_data0[183] rd_data1[185] rd_data1[247]}
  1925.4 {rd_data1[57]}
  1925.6 {rd_data1[252]}
  1925.8 {rd_data1[130]}
  1926.0 {rd_data0[90]}
  1926.4 {rd_data0[218]}
  1926.5 {rd_data1[194]}
  1926.7 {rd_data0[119]}
  1926.8 {rd_data1[249]}
  1926.9 {rd_data0[60]}
  1927.1 {rd_data0[247] rd_data0[249]}
  1927.2 {rd_data1[121]}
  1927.3 {rd_data1[98]}
  1927.6 {rd_data0[98]}
  1928.1 {rd_data1[34]}
  1928.4 {rd_data0[49]}
  1928.5 {rd_data1[49]}
  1928.6 {rd_data1[66]}
  1929.1 {rd_data0[124]}
  1929.3 {rd_data1[113]}
  1929.6 {rd_data0[34]}
  1929.8 {rd_data1[20]}
  1929.9 {rd_data1[44]}
  1930.1 {rd_data0[23]}
  1930.3 {rd_data0[2]}
  1930.4 {rd_data0[113]}
  1930.8 {rd_data0[44] rd_data1[108]}
  1931.2 {rd_data1[192]}
  1931.3 {rd_data0[151]}
  1931.4 {rd_data1[148]}
  1931.6 {rd_data1[128]}
  1931.7 {rd_data1[84]}
  1932.0 {rd_data0[69]}
  1932.3 {rd_data0[133]}
  1932.7 {rd_data1[11]}
  1932.9 {rd_data0[108]}
  1933.3 {rd_data1[212]}
  1933.4 {rd_data1[39]}
  1933.5 {rd_data1[75]}
  1933.6 {rd_data0[39]}
  1933.8 {rd_data0[197]}
  1934.0 {rd_data0[87] rd_data0[140]}
  1934.1 {rd_data0[5]}
  1934.4 {rd_data0[167]}
  1934.6 {rd_data1[187]}
  1934.8 {rd_data0[165]}
  1935.2 {rd_data0[215]}
  1935.4 {rd_data0[187] rd_data1[167] rd_data1[251]}
  1935.6 {rd_data1[23]}
  1936.2 {rd_data0[7]}
  1936.5 {rd_data1[58]}
  1936.7 {rd_data1[186]}
  1936.9 {rd_data0[58] rd_data1[151]}
  1937.1 {rd_data0[186] rd_data0[251]}
  1937.2 {rd_data1[250]}
  1937.6 {rd_data1[122]}
  1937.8 {rd_data0[135]}
  1937.9 {rd_data0[71] rd_data1[87]}
  1938.2 {rd_data1[165]}
  1938.5 {rd_data1[133]}
  1938.9 {rd_data0[122]}
  1939.1 {rd_data0[250] rd_data1[215]}
  1939.4 {rd_data1[5] rd_data1[7] rd_data1[69] rd_data1[197]}
  1939.8 {rd_data0[199]}
  1940.1 {rd_data0[204]}
  1940.3 {rd_data1[127] rd_data1[229]}
  1940.4 {rd_data0[229] rd_data1[255]}
  1940.7 {rd_data1[140] rd_data1[172]}
  1940.9 {rd_data1[135]}
  1941.1 {rd_data0[64]}
  1941.3 {rd_data1[191]}
  1941.4 {rd_data1[71]}
  1942.5 {rd_data1[63] rd_data1[226]}
  1943.0 {rd_data0[85] rd_data1[199]}
  1944.3 {rd_data1[162]}
  1944.4 {rd_data0[24]}
  1944.5 {rd_data0[17]}
  1944.6 {rd_data0[127]}
  1945.6 {rd_data0[191]}
  1946.2 {rd_data0[145]}
  1946.4 {rd_data0[81]}
  1946.9 {rd_data0[63]}
  1947.0 {rd_data0[255]}
  1947.6 {rd_data0[37]}
  1948.2 {rd_data0[209]}
  1949.7 {rd_data0[101]}
  1950.2 {rd_data0[172]}
  1950.8 {rd_data1[37]}
  1951.0 {rd_data0[12] rd_data0[236]}
  1951.6 {rd_data1[204]}
  1952.0 {rd_data0[76]}
  1953.0 {rd_data1[101]}
  1955.6 {rd_data1[17]}
  1957.2 {rd_data1[145]}
  1957.7 {rd_data1[81]}
  1959.2 {rd_data1[209]}
  2565.8 {wb_hold}
}

set unit_input_budgets(jl2_mshr) {
  195.4 {alloc_idx[0]}
  196.9 {inst_done_idx[2]}
  201.8 {tgt_park_join}
  202.1 {alloc_idx[2]}
  203.1 {tgt_park_idx[3]}
  205.4 {tgt_park_idx[0]}
  206.7 {line_lost_idx[3]}
  207.1 {line_lost_idx[2]}
  207.2 {alloc_idx[1]}
  207.5 {tgt_park_idx[1]}
  207.9 {line_lost_idx[0]}
  208.4 {inst_done_idx[0]}
  209.1 {alloc_idx[3]}
  209.4 {line_lost_idx[1]}
  209.6 {inst_done_idx[1]}
  210.1 {tgt_park_idx[2]}
  210.3 {inst_done_idx[3]}
  215.2 {iq_push_line[7]}
  215.6 {iq_push_line[1] iq_push_line[16] iq_push_line[33] iq_push_line[41]}
  215.9 {iq_push_line[27]}
  216.4 {iq_push_line[40]}
  216.6 {iq_push_line[4] iq_push_line[22]}
  216.7 {iq_push_line[32]}
  217.1 {iq_push_line[21]}
  217.4 {iq_push_line[8]}
  217.5 {iq_push_line[17] iq_push_line[31]}
  217.6 {iq_push_line[3] iq_push_line[13] iq_push_line[24] iq_push_line[29]}
  217.9 {iq_push_line[9] iq_push_line[15]}
  218.7 {iq_push_line[20]}
  218.8 {iq_push_line[0] iq_push_line[35]}
  218.9 {iq_push_line[2] iq_push_line[12]}
  219.1 {iq_push_line[25] iq_push_line[38]}
  219.4 {iq_push_line[11]}
  219.5 {iq_push_line[39]}
  219.7 {iq_push_line[10] iq_push_line[19] iq_push_line[36]}
  220.8 {iq_push_line[14]}
  221.0 {iq_push_line[23]}
  221.2 {iq_push_line[34]}
  222.7 {iq_push_line[5]}
  222.9 {iq_line_flat[236]}
  223.2 {iq_line_flat[223] iq_line_flat[240]}
  223.4 {iq_push_line[30]}
  223.5 {iq_line_flat[248]}
  223.6 {iq_line_flat[73]}
  223.7 {iq_valid_vec[6]}
  224.0 {iq_line_flat[244]}
  224.1 {iq_line_flat[217]}
  224.2 {iq_line_flat[218]}
  224.4 {iq_line_flat[235]}
  224.5 {iq_line_flat[222]}
  224.7 {iq_line_flat[215]}
  224.9 {iq_line_flat[234]}
  225.7 {iq_line_flat[225]}
  226.0 {lk_line[30] lk_line[34]}
  226.4 {iq_push_line[28]}
  227.4 {iq_push_line[37]}
  227.5 {iq_push_line[6] iq_valid_vec[1]}
  228.0 {iq_valid_vec[2]}
  229.0 {iq_line_flat[228]}
  229.2 {iq_push_line[18]}
  229.8 {iq_valid_vec[5]}
  229.9 {iq_push_line[26]}
  230.0 {iq_valid_vec[0]}
  232.0 {iq_line_flat[249]}
  233.4 {iq_valid_vec[4]}
  234.9 {iq_valid_vec[7]}
  236.8 {lk_line[7] lk_line[8] lk_line[9] lk_line[10] lk_line[11] lk_line[12] lk_line[13] lk_line[14] lk_line[15] lk_line[16] lk_line[17] lk_line[18] lk_line[19] lk_line[20] lk_line[21] lk_line[22] lk_line[23] lk_line[24] lk_line[25] lk_line[26] lk_line[27] lk_line[28] lk_line[29] lk_line[31] lk_line[32] lk_line[33] lk_line[35] lk_line[36] lk_line[37] lk_line[38] lk_line[39] lk_line[40] lk_line[41]}
  237.7 {tgt_done_idx[3]}
  239.0 {iq_valid_vec[3]}
  240.8 {tgt_done_idx[0]}
  241.0 {tgt_done_idx[1]}
  244.2 {iq_line_flat[254] iq_line_flat[287]}
  244.3 {iq_line_flat[271]}
  244.4 {iq_line_flat[2]}
  244.5 {iq_line_flat[260] iq_line_flat[265] tgt_done_idx[2]}
  244.6 {iq_line_flat[259] iq_line_flat[285]}
  244.8 {iq_line_flat[289]}
  245.0 {iq_line_flat[264]}
  245.3 {iq_line_flat[273]}
  245.4 {iq_line_flat[82]}
  245.5 {iq_line_flat[108]}
  245.6 {iq_line_flat[78]}
  245.7 {iq_line_flat[214] iq_line_flat[279]}
  245.8 {iq_line_flat[46] iq_line_flat[69]}
  245.9 {iq_line_flat[5] iq_line_flat[269]}
  246.0 {iq_line_flat[7] iq_line_flat[116]}
  246.1 {iq_line_flat[36] iq_line_flat[121] iq_line_flat[124]}
  246.3 {iq_line_flat[32] iq_line_flat[84] iq_line_flat[85] iq_line_flat[107] iq_line_flat[113]}
  246.4 {iq_line_flat[81] iq_line_flat[93] iq_line_flat[99] iq_line_flat[247] iq_line_flat[256] iq_line_flat[286]}
  246.6 {iq_line_flat[74]}
  246.7 {iq_line_flat[0] iq_line_flat[25]}
  246.8 {iq_line_flat[53] iq_line_flat[68]}
  246.9 {iq_line_flat[15]}
  247.0 {iq_line_flat[17]}
  247.2 {iq_line_flat[13] iq_line_flat[22] iq_line_flat[67] iq_line_flat[216]}
  247.3 {iq_line_flat[111]}
  247.4 {iq_line_flat[114] iq_line_flat[226]}
  247.5 {lk_line[0] lk_line[2] lk_line[3] lk_line[4] lk_line[5]}
  247.6 {iq_line_flat[20] iq_line_flat[66] iq_line_flat[102]}
  247.7 {iq_line_flat[92]}
  247.8 {iq_line_flat[238]}
  248.1 {iq_line_flat[230] iq_line_flat[242] iq_line_flat[276]}
  248.2 {iq_line_flat[83]}
  248.3 {iq_line_flat[160] iq_line_flat[282]}
  248.4 {iq_line_flat[65] iq_line_flat[86] iq_line_flat[98] lk_line[1]}
  248.5 {iq_line_flat[71] iq_line_flat[134] iq_line_flat[278]}
  248.6 {iq_line_flat[75] iq_line_flat[95] iq_line_flat[103] iq_line_flat[284] iq_line_flat[292]}
  248.7 {iq_line_flat[119] iq_line_flat[231] iq_line_flat[255]}
  248.9 {iq_line_flat[79] iq_line_flat[133] iq_line_flat[165] iq_line_flat[291]}
  249.0 {iq_line_flat[253] iq_line_flat[277] iq_line_flat[290]}
  249.1 {iq_line_flat[261] iq_line_flat[266]}
  249.2 {iq_line_flat[23] iq_line_flat[132] iq_line_flat[143] iq_line_flat[272] iq_line_flat[274]}
  249.3 {iq_line_flat[153] iq_line_flat[191]}
  249.4 {iq_line_flat[54] iq_line_flat[109] iq_line_flat[122] iq_line_flat[149] iq_line_flat[246]}
  249.5 {iq_line_flat[49]}
  249.6 {iq_line_flat[52] iq_line_flat[193] iq_line_flat[280]}
  249.7 {iq_line_flat[130] iq_line_flat[159] iq_line_flat[176] iq_line_flat[227]}
  249.8 {iq_line_flat[44] iq_line_flat[56] iq_line_flat[60] iq_line_flat[91] iq_line_flat[125] iq_line_flat[175] iq_line_flat[263] iq_line_flat[267]}
  249.9 {iq_line_flat[28] iq_line_flat[31] iq_line_flat[96] iq_line_flat[97] iq_line_flat[207]}
  250.0 {iq_line_flat[43] iq_line_flat[72] iq_line_flat[88] iq_line_flat[177]}
  250.1 {iq_line_flat[37] iq_line_flat[40] iq_line_flat[77] iq_line_flat[154] iq_line_flat[178] iq_line_flat[213]}
  250.2 {iq_line_flat[50] iq_line_flat[115] iq_line_flat[127] iq_line_flat[257]}
  250.3 {iq_line_flat[4] iq_line_flat[27] iq_line_flat[87] iq_line_flat[94] iq_line_flat[151] iq_line_flat[188] iq_line_flat[252]}
  250.4 {iq_line_flat[62] iq_line_flat[118] iq_line_flat[171] iq_line_flat[192]}
  250.5 {iq_line_flat[48] iq_line_flat[55] iq_line_flat[221] iq_line_flat[299]}
  250.6 {iq_line_flat[167]}
  250.7 {iq_line_flat[3] iq_line_flat[19] iq_line_flat[33] iq_line_flat[41] iq_line_flat[47] iq_line_flat[89] iq_line_flat[117] iq_line_flat[131] iq_line_flat[157] iq_line_flat[283]}
  250.8 {iq_line_flat[76] iq_line_flat[101] iq_line_flat[211] iq_line_flat[219] iq_line_flat[241]}
  250.9 {iq_line_flat[1] iq_line_flat[42] iq_line_flat[80]}
  251.0 {iq_line_flat[39] iq_line_flat[70] iq_line_flat[281]}
  251.1 {iq_line_flat[64] iq_line_flat[147] iq_line_flat[161] iq_line_flat[210] iq_line_flat[293]}
  251.2 {iq_line_flat[112] iq_line_flat[120] lk_line[6]}
  251.3 {iq_line_flat[196] iq_line_flat[319] iq_line_flat[325] iq_line_flat[333]}
  251.4 {iq_line_flat[30] iq_line_flat[204] iq_line_flat[301]}
  251.5 {iq_line_flat[9] iq_line_flat[135] iq_line_flat[145] iq_line_flat[156] iq_line_flat[275] iq_line_flat[306]}
  251.6 {iq_line_flat[18] iq_line_flat[24] iq_line_flat[186] iq_line_flat[251] iq_line_flat[295] iq_line_flat[313]}
  251.7 {iq_line_flat[10] iq_line_flat[21] iq_line_flat[199] iq_line_flat[212]}
  251.8 {iq_line_flat[126] iq_line_flat[202] iq_line_flat[239] iq_line_flat[303] iq_line_flat[317] iq_line_flat[318] iq_line_flat[331]}
  251.9 {iq_line_flat[59] iq_line_flat[139] iq_line_flat[158] iq_line_flat[310] iq_line_flat[330]}
  252.0 {iq_line_flat[51] iq_line_flat[297] iq_line_flat[308] iq_line_flat[324]}
  252.1 {iq_line_flat[268] iq_line_flat[320] iq_line_flat[332]}
  252.2 {iq_line_flat[323]}
  252.3 {iq_line_flat[129]}
  252.4 {iq_line_flat[58]}
  252.5 {iq_line_flat[148]}
  252.6 {iq_line_flat[16] iq_line_flat[142] iq_line_flat[170] iq_line_flat[326]}
  252.8 {iq_line_flat[45] iq_line_flat[57] iq_line_flat[63] iq_line_flat[90] iq_line_flat[208] iq_line_flat[305]}
  252.9 {iq_line_flat[141] iq_line_flat[155] iq_line_flat[237]}
  253.0 {iq_line_flat[11] iq_line_flat[169]}
  253.1 {iq_line_flat[110] iq_line_flat[243]}
  253.2 {iq_line_flat[174]}
  253.3 {iq_line_flat[138] iq_line_flat[146] iq_line_flat[182] iq_line_flat[307]}
  253.5 {iq_line_flat[104] iq_line_flat[190]}
  253.6 {iq_line_flat[61] iq_line_flat[136]}
  253.7 {iq_line_flat[172]}
  253.8 {iq_line_flat[123] iq_line_flat[128]}
  253.9 {iq_line_flat[180]}
  254.1 {iq_line_flat[100] iq_line_flat[197]}
  254.2 {iq_line_flat[137] iq_line_flat[201]}
  254.3 {iq_line_flat[150]}
  254.5 {iq_line_flat[168] iq_line_flat[187] iq_line_flat[198]}
  254.7 {iq_line_flat[262]}
  254.8 {iq_line_flat[270] iq_line_flat[288]}
  254.9 {iq_line_flat[140] iq_line_flat[179] iq_line_flat[296]}
  255.0 {iq_line_flat[328]}
  255.1 {iq_line_flat[8] iq_line_flat[300]}
  255.2 {iq_line_flat[105] iq_line_flat[106]}
  255.3 {iq_line_flat[26]}
  255.4 {iq_line_flat[224] iq_line_flat[309]}
  255.6 {iq_line_flat[194] iq_line_flat[245] iq_line_flat[294] iq_line_flat[304]}
  255.7 {iq_line_flat[6] iq_line_flat[35] iq_line_flat[220]}
  255.9 {iq_line_flat[181] iq_line_flat[322] iq_line_flat[327]}
  256.2 {iq_line_flat[164] iq_line_flat[209]}
  256.3 {iq_line_flat[206] iq_line_flat[250]}
  256.6 {iq_line_flat[302]}
  256.7 {iq_line_flat[166] iq_line_flat[232]}
  256.8 {iq_line_flat[12] iq_line_flat[185] iq_line_flat[316]}
  256.9 {iq_line_flat[29] iq_line_flat[229] iq_line_flat[233]}
  257.0 {iq_line_flat[14] iq_line_flat[311]}
  257.2 {iq_line_flat[329]}
  257.3 {iq_line_flat[195] iq_line_flat[203]}
  257.4 {iq_line_flat[334]}
  257.6 {iq_line_flat[298]}
  257.8 {iq_line_flat[315]}
  257.9 {iq_line_flat[205]}
  258.2 {iq_line_flat[184] iq_line_flat[189]}
  258.8 {iq_line_flat[200]}
  259.0 {iq_line_flat[34]}
  259.5 {iq_line_flat[163]}
  259.6 {iq_line_flat[321]}
  259.7 {iq_line_flat[144]}
  259.8 {iq_line_flat[38]}
  260.1 {iq_line_flat[162]}
  261.0 {iq_line_flat[312]}
  261.2 {iq_line_flat[183]}
  261.4 {iq_line_flat[152]}
  261.6 {iq_line_flat[173]}
  262.2 {iq_line_flat[314]}
  263.0 {iq_line_flat[258]}
  263.1 {iq_line_flat[335]}
  267.5 {dat_txn[2]}
  278.9 {dat_txn[0]}
  281.1 {dat_txn[1]}
  296.0 {alloc_way[1]}
  297.9 {dat_txn[3]}
  303.9 {rsv_set[0]}
  304.0 {dat_line[16] rsv_set[3]}
  306.8 {rsv_set[6]}
  307.4 {rsv_set[4]}
  307.5 {rsv_set[2]}
  307.9 {rsv_set[5]}
  308.6 {rsv_set[1]}
  309.8 {dat_line[17]}
  311.9 {alloc_kind[0]}
  327.4 {alloc_way[0]}
  337.8 {tgt_park_write}
  340.2 {dat_txn[4]}
  341.4 {dat_line[15]}
  341.7 {dat_txn[5]}
  341.8 {dat_line[22]}
  343.8 {dat_line[0]}
  344.1 {dat_line[9] dat_line[12]}
  344.2 {dat_line[18]}
  344.6 {dat_line[3]}
  345.8 {dat_line[27]}
  346.5 {dat_line[20]}
  346.6 {dat_line[36]}
  348.4 {alloc_kind[1]}
  349.3 {dat_state[1]}
  350.5 {dat_line[5]}
  351.3 {dat_line[4]}
  352.6 {dat_line[19]}
  357.2 {dat_line[33]}
  360.5 {dat_line[26]}
  360.6 {dat_line[1] dat_line[30]}
  361.2 {dat_line[35]}
  361.8 {dat_line[14]}
  362.7 {dat_line[37]}
  362.8 {dat_line[21]}
  362.9 {dat_line[24]}
  363.1 {dat_line[28] vic_free_idx[1]}
  363.9 {vic_free_idx[2]}
  365.4 {dat_valid}
  365.7 {dat_line[39]}
  366.6 {dat_line[6]}
  369.1 {dat_line[34]}
  369.2 {dat_line[7]}
  369.4 {dat_line[13]}
  370.1 {dat_line[31]}
  370.5 {dat_beat}
  372.9 {vic_free_idx[0]}
  376.0 {dat_line[32]}
  379.1 {dat_line[2]}
  381.6 {dat_line[11]}
  382.2 {dat_line[40]}
  389.3 {dat_line[25]}
  405.8 {dat_line[38]}
  406.3 {dat_line[23]}
  407.5 {dat_line[29]}
  407.8 {dat_line[41]}
  408.1 {dat_line[8]}
  409.8 {dat_state[2]}
  415.9 {alloc_valid}
  416.6 {dat_line[10]}
  443.7 {dat_state[0]}
  503.5 {inst_done_valid}
  517.2 {vic_free_valid}
  529.6 {rsp_txn[1]}
  546.0 {rsp_txn[0]}
  547.0 {tgt_done_valid}
  547.7 {rsp_txn[3]}
  571.3 {rsp_txn[2]}
  604.4 {rsp_op}
  631.4 {rsp_line[32]}
  638.4 {rsp_line[27]}
  654.4 {rsp_line[2]}
  660.0 {rsp_line[29]}
  666.6 {rsp_txn[5]}
  666.8 {rsp_line[1]}
  667.7 {rsp_line[17]}
  668.8 {rsp_line[9]}
  669.3 {rsp_line[8]}
  669.8 {rsp_line[36]}
  670.2 {rsp_line[3]}
  671.8 {rsp_line[41]}
  672.6 {tgt_park_valid}
  672.8 {rsp_line[0]}
  673.0 {rsp_line[31]}
  674.0 {rsp_line[10]}
  675.2 {rsp_line[6]}
  688.0 {rsp_line[33]}
  689.4 {rsp_line[20]}
  692.2 {rsp_line[13]}
  694.6 {rsp_line[22]}
  695.1 {rsp_line[25]}
  709.5 {rsp_line[40]}
  716.1 {rsp_line[34]}
  721.6 {rsp_line[4]}
  721.7 {rsp_line[26]}
  721.8 {rsp_line[11]}
  723.0 {rsp_line[18]}
  726.9 {rsp_line[37]}
  727.8 {rsp_line[12]}
  728.5 {rsp_line[35]}
  732.5 {rsp_line[15]}
  737.2 {rsp_txn[4]}
  740.0 {rsp_line[30]}
  741.1 {rsp_line[14]}
  744.9 {rsp_line[24]}
  745.1 {rsp_line[38]}
  746.1 {rsp_line[28]}
  746.3 {alloc_prim_op[1]}
  746.5 {rsp_line[7]}
  748.3 {alloc_prim_op[0]}
  749.7 {rsp_line[19]}
  753.7 {rsp_line[5]}
  753.8 {alloc_prim_op[3]}
  761.6 {alloc_prim_op[2]}
  762.6 {rsp_line[16]}
  765.3 {rsp_line[21]}
  767.8 {rsp_line[23]}
  769.8 {rsp_line[39]}
  825.4 {rsp_valid}
  936.3 {rsp_state[1]}
  943.9 {rsp_state[2]}
  1043.5 {alloc_line[4] alloc_line[16] alloc_line[19] alloc_line[22] alloc_line[36] alloc_line[37] alloc_line[38] alloc_line[39] alloc_line[40]}
  1043.8 {alloc_line[0] alloc_line[1] alloc_line[2] alloc_line[3] alloc_line[5] alloc_line[6] alloc_line[7] alloc_line[8] alloc_line[9] alloc_line[10] alloc_line[11] alloc_line[12] alloc_line[13] alloc_line[14] alloc_line[15] alloc_line[17] alloc_line[18] alloc_line[20] alloc_line[21] alloc_line[23] alloc_line[24] alloc_line[25] alloc_line[26] alloc_line[27] alloc_line[28] alloc_line[29] alloc_line[30] alloc_line[31] alloc_line[32] alloc_line[33] alloc_line[34] alloc_line[35]}
  1072.9 {rsp_state[0]}
  1169.3 {line_lost_valid}
  1243.6 {alloc_line[41]}
  1253.7 {alloc_state[2]}
  1261.6 {alloc_state[0]}
  1277.5 {alloc_vic[0] alloc_vic[1]}
  1278.1 {alloc_vic[2]}
  1283.3 {alloc_state[1]}
  1294.0 {alloc_prim_beat alloc_prim_id[*]}
  1593.8 {alloc_prim_valid}
  1776.3 {alloc_prim_size64}
  1847.6 {ack_sent}
  1885.4 {req_sent}
  1910.3 {fill_rd_idx[3]}
  1914.2 {dat_data[*]}
  1970.9 {iq_push_valid}
  2003.6 {lr_release}
  2023.1 {fill_rd_idx[0] fill_rd_idx[1] fill_rd_idx[2]}
  2129.6 {inst_grant}
  2322.8 {ack_blocked}
  2333.8 {req_blocked}
  2445.3 {fill_rd_en}
}

set unit_output_budgets(jl2_mshr) {
  119.6 {inst_state[1] inst_state[2] inst_vic[*] inst_way[*]}
  119.9 {inst_state[0]}
  218.6 {ack_line[5] ack_line[15]}
  218.8 {ack_line[6] ack_line[7] ack_line[8] ack_line[9] ack_line[10] ack_line[11] ack_line[12] ack_line[13] ack_line[14] ack_line[16] ack_line[17] ack_line[18] ack_line[19] ack_line[20] ack_line[21] ack_line[22] ack_line[23] ack_line[24] ack_line[25] ack_line[26] ack_line[27] ack_line[28] ack_line[29] ack_line[30] ack_line[31] ack_line[32] ack_line[33] ack_line[34]}
  226.9 {ack_txn[0] ack_txn[1] ack_txn[2] ack_txn[3]}
  228.2 {ack_line[36] ack_line[37] ack_line[38] ack_line[39] ack_line[40]}
  228.3 {ack_line[0] ack_line[1] ack_line[2] ack_line[3] ack_line[4] ack_line[41]}
  231.7 {ack_line[35]}
  240.7 {inst_line[7] inst_line[9] inst_line[10] inst_line[11] inst_line[12] inst_line[41]}
  240.8 {inst_line[20] inst_line[21] inst_line[28] inst_line[35] inst_line[38] inst_line[39]}
  240.9 {inst_line[17] inst_line[27] inst_line[32]}
  241.0 {inst_line[5] inst_line[6] inst_line[14] inst_line[15] inst_line[24] inst_line[25] inst_line[26] inst_line[30] inst_line[31] inst_line[33] inst_line[34] inst_line[37] inst_line[40] inst_prim_id[0] inst_prim_id[1] inst_prim_id[2] inst_prim_id[3] inst_prim_id[4]}
  241.1 {inst_line[1] inst_line[2]}
  241.2 {inst_line[8] inst_line[13]}
  241.3 {inst_prim_id[5]}
  242.8 {inst_line[16] inst_line[29]}
  243.0 {inst_line[0] inst_line[4]}
  243.3 {inst_line[18]}
  243.5 {inst_line[19] inst_line[22]}
  276.3 {inst_line[3]}
  279.4 {inst_line[36]}
  319.9 {req_op[1]}
  322.9 {req_txn[0] req_txn[1] req_txn[2]}
  323.0 {req_txn[3]}
  324.7 {req_line[0] req_line[1] req_line[2] req_line[3] req_line[5] req_line[6]}
  324.8 {req_line[7] req_line[8] req_line[9] req_line[10] req_line[11] req_line[12] req_line[13] req_line[14] req_line[15] req_line[17] req_line[18] req_line[20] req_line[21] req_line[23] req_line[24] req_line[25] req_line[26] req_line[27] req_line[28] req_line[29] req_line[30] req_line[31] req_line[32] req_line[33] req_line[34] req_line[35]}
  325.0 {req_line[37] req_line[38] req_line[39] req_line[40]}
  325.1 {req_line[4] req_line[16] req_line[19] req_line[22] req_line[36] req_line[41]}
  330.4 {req_op[0]}
  347.7 {req_retain}
  348.2 {inst_line[23]}
  392.1 {inst_prim_beat}
  936.5 {fill_rd_data[*]}
  1083.5 {err_line[34] err_line[35] err_line[36] err_line[37] err_line[38] err_line[39] err_line[40]}
  1084.2 {err_line[4] err_line[5] err_line[6] err_line[7] err_line[8] err_line[9] err_line[10] err_line[11] err_line[12] err_line[13] err_line[14] err_line[15] err_line[16] err_line[17] err_line[18] err_line[19] err_line[20] err_line[21] err_line[22] err_line[23] err_line[24] err_line[25] err_line[26] err_line[27] err_line[28] err_line[29] err_line[30] err_line[31] err_line[32] err_line[33]}
  1103.2 {err_line[3]}
  1103.8 {err_line[2]}
  1163.2 {err_type[1]}
  1172.7 {err_type[2]}
  1194.3 {err_line[41]}
  1198.8 {err_line[1]}
  1203.8 {err_line[0]}
  1217.5 {req_queued}
  1267.7 {ack_queued}
  1270.3 {ack_valid}
  1340.3 {err_type[0]}
  1394.1 {err_valid}
  1416.5 {lk_drain}
  1420.7 {req_valid}
  1469.8 {dat_crd_return[1]}
  1509.2 {dat_crd_return[0]}
  1522.3 {inst_aged}
  1565.3 {lk_hit}
  1567.2 {busy_count[3]}
  1570.9 {inst_kind[1]}
  1588.4 {rsv_ways[1]}
  1604.2 {rsv_ways[3]}
  1611.9 {busy_count[2]}
  1615.4 {rsv_ways[2]}
  1623.1 {lk_idx[0]}
  1625.4 {rsv_ways[0]}
  1637.6 {inst_kind[0]}
  1647.3 {busy_count[4]}
  1672.0 {lk_idx[2]}
  1692.5 {lk_idx[1]}
  1695.0 {lk_idx[3]}
  1741.6 {busy_count[1]}
  1864.0 {busy_count[0]}
  2044.5 {inst_prim_valid}
  2063.3 {inst_prim_size64}
  2091.6 {inst_valid}
  2122.6 {inst_prim_op[2]}
  2124.5 {inst_prim_op[3]}
  2125.0 {inst_prim_op[0]}
  2125.2 {inst_prim_op[1]}
  2261.5 {free_vec[9]}
  2303.2 {drain_vec[13]}
  2312.8 {drain_vec[10]}
  2336.3 {free_vec[5]}
  2337.6 {free_vec[12]}
  2340.1 {drain_vec[15]}
  2357.3 {drain_vec[3]}
  2395.2 {drain_vec[4]}
  2400.5 {drain_vec[12]}
  2400.7 {drain_vec[7]}
  2402.9 {drain_vec[11]}
  2409.5 {drain_vec[1]}
  2411.4 {free_vec[8]}
  2419.5 {free_vec[13]}
  2419.7 {drain_vec[14]}
  2420.5 {drain_vec[8]}
  2421.7 {drain_vec[9]}
  2442.8 {drain_vec[2]}
  2455.2 {drain_vec[0]}
  2457.5 {drain_vec[5]}
  2459.9 {drain_vec[6]}
  2463.1 {free_vec[6]}
  2463.2 {free_vec[15]}
  2463.8 {free_vec[14]}
  2472.6 {free_vec[10]}
  2475.2 {free_vec[11]}
  2483.3 {free_vec[7]}
  2493.8 {free_vec[2]}
  2498.6 {free_vec[1]}
  2500.8 {free_vec[4]}
  2504.1 {free_vec[3]}
  2534.5 {free_vec[0]}
  2569.7 {inst_idx[2]}
  2570.4 {retire_idx[3]}
  2571.3 {inst_idx[0] retire_valid}
  2572.6 {retire_idx[1]}
  2577.4 {inst_idx[3] retire_idx[0] retire_idx[2]}
  2583.9 {inst_idx[1]}
}

set unit_input_budgets(jl2_victim_buf) {
  292.1 {alloc_kind[1]}
  306.9 {alloc_kind[0]}
  320.9 {alloc_idx[2]}
  332.2 {alloc_idx[1]}
  337.1 {alloc_idx[0]}
  572.2 {data_idx[1]}
  576.5 {data_idx[2]}
  595.6 {snp_op}
  603.4 {data_idx[0]}
  609.1 {data_valid}
  636.3 {alloc_state[0]}
  646.6 {alloc_state[2]}
  677.9 {alloc_state[1]}
  750.7 {rsp_txn[2]}
  776.1 {rsp_txn[1]}
  779.4 {rsp_txn[0]}
  822.5 {rsp_op}
  859.9 {rsp_valid}
  917.3 {rsp_txn[5]}
  980.5 {rsp_txn[3]}
  986.2 {rsp_txn[4]}
  987.6 {rsp_line[10]}
  989.5 {rsp_line[21]}
  993.5 {rsp_line[11]}
  994.4 {rsp_line[4]}
  1004.6 {rsp_line[36]}
  1005.8 {rsp_line[29]}
  1009.4 {rsp_line[19]}
  1014.4 {rsp_line[15]}
  1030.9 {rsp_line[26]}
  1035.0 {rsp_line[8]}
  1036.3 {rsp_line[24]}
  1037.6 {rsp_line[27]}
  1043.7 {rsp_line[38]}
  1044.4 {rsp_line[32]}
  1047.0 {rsp_line[28]}
  1050.8 {rsp_line[12]}
  1052.4 {rsp_line[31]}
  1056.3 {rsp_line[17]}
  1056.8 {rsp_line[22]}
  1063.8 {rsp_line[33]}
  1065.0 {rsp_line[20]}
  1065.8 {rsp_line[40]}
  1068.4 {rsp_line[13]}
  1070.6 {rsp_line[39]}
  1071.7 {rsp_line[35]}
  1074.3 {rsp_line[34]}
  1077.9 {rsp_line[23]}
  1078.8 {rsp_line[37]}
  1082.7 {rsp_line[6]}
  1082.8 {rsp_line[7]}
  1085.0 {snp_idx[0]}
  1086.6 {rsp_line[2]}
  1095.6 {rsp_line[5]}
  1098.1 {rsp_line[3]}
  1098.4 {rsp_line[18]}
  1103.3 {rsp_line[0]}
  1104.8 {rsp_line[41]}
  1105.7 {rsp_line[16]}
  1107.8 {rsp_line[9]}
  1117.5 {rsp_line[1]}
  1127.2 {rsp_line[30]}
  1129.6 {rsp_line[25]}
  1130.1 {rsp_line[14]}
  1234.6 {snp_idx[1]}
  1245.1 {snp_idx[2]}
  1560.2 {snp_valid}
  1576.5 {dat_sent}
  1602.8 {alloc_txn[0] alloc_txn[1] alloc_txn[2] alloc_txn[3] alloc_txn[5]}
  1756.6 {alloc_line[8] alloc_line[9] alloc_line[11] alloc_line[14] alloc_line[16] alloc_line[18] alloc_line[19] alloc_line[20] alloc_line[22] alloc_line[23] alloc_line[25] alloc_line[26] alloc_line[29] alloc_line[30] alloc_line[31] alloc_line[32] alloc_line[34] alloc_line[35] alloc_line[36] alloc_line[38]}
  1757.4 {alloc_line[17]}
  1765.3 {alloc_line[6]}
  1769.1 {alloc_line[40]}
  1770.8 {alloc_line[7] alloc_line[10] alloc_line[12] alloc_line[13] alloc_line[21] alloc_line[24] alloc_line[27] alloc_line[28] alloc_line[33] alloc_line[37]}
  1771.7 {alloc_line[15] alloc_line[39] alloc_line[41]}
  1786.7 {alloc_line[0]}
  1798.0 {alloc_line[5]}
  1808.6 {alloc_line[2] alloc_line[3] alloc_line[4]}
  1810.2 {alloc_line[1]}
  1815.9 {alloc_valid}
  2107.0 {req_blocked}
  2171.0 {req_sent}
  2476.0 {data[289]}
  2476.6 {data[263] data[327] data[356] data[391] data[421] data[455] data[485]}
  2476.7 {data[293]}
  2476.8 {data[273] data[279] data[343] data[357] data[401] data[407] data[465] data[471]}
  2476.9 {data[337]}
  2477.1 {data[229]}
  2477.2 {data[292] data[420] data[484]}
  2477.5 {data[228]}
  2477.7 {data[286]}
  2478.0 {data[71] data[135] data[199]}
  2478.3 {data[100] data[164] data[165]}
  2478.5 {data[37]}
  2478.6 {data[7] data[36] data[101]}
  2478.7 {data[321]}
  2478.8 {data[255]}
  2479.1 {data[323]}
  2479.4 {data[257]}
  2479.5 {data[261]}
  2479.7 {data[63] data[127]}
  2479.9 {data[191]}
  2480.2 {data[5] data[60] data[69] data[124] data[276] data[325] data[340] data[395] data[404] data[459] data[468]}
  2480.7 {data[137] data[201]}
  2480.9 {data[260]}
  2481.1 {data[67] data[324]}
  2486.5 {data[452]}
  2489.2 {data[12] data[76]}
  2489.8 {data[509]}
  2490.1 {data[22] data[34] data[38] data[39] data[53] data[55] data[98] data[102] data[105] data[109] data[117] data[119] data[162] data[166] data[167] data[169] data[174] data[183] data[187] data[267] data[331]}
  2490.2 {data[32] data[45] data[96] data[97] data[129] data[149] data[160] data[161] data[193] data[386] data[445] data[450]}
  2490.3 {data[225] data[226] data[230] data[238] data[247] data[251] data[278] data[280] data[288] data[290] data[294] data[295] data[311] data[354] data[358] data[361] data[365] data[373] data[375] data[405] data[422] data[423] data[430] data[439] data[443] data[481] data[486] data[494] data[503] data[507]}
  2490.4 {data[301] data[309] data[352] data[353] data[416] data[417] data[425] data[480]}
  2490.8 {data[224] data[396]}
  2490.9 {data[23] data[87] data[151] data[215] data[393] data[457]}
  2491.2 {data[236] data[277]}
  2491.3 {data[320]}
  2491.4 {data[132]}
  2491.7 {data[21] data[418] data[482]}
  2491.8 {data[136] data[444] data[508]}
  2492.0 {data[384] data[392] data[448]}
  2492.2 {data[188]}
  2492.4 {data[252]}
  2492.8 {data[460]}
  2496.6 {data[196]}
  2498.3 {data[3]}
  2498.4 {data[259]}
  2500.1 {data[4] data[68]}
  2501.7 {data[190]}
  2503.5 {data[2]}
  2503.7 {data[322]}
  2504.4 {data[140]}
  2505.6 {data[8] data[72] data[200]}
  2505.8 {data[1] data[9] data[26] data[27] data[28] data[29] data[33] data[41] data[54] data[57] data[58] data[61] data[62] data[65] data[73] data[86] data[90] data[91] data[92] data[93] data[118] data[121] data[125] data[150] data[154] data[155] data[156] data[158] data[173] data[182] data[185] data[186] data[214] data[218] data[219] data[220] data[233] data[237] data[249]}
  2506.0 {data[11] data[130] data[138] data[139] data[194] data[203] data[265] data[266] data[298] data[328] data[329] data[330] data[362] data[426] data[427] data[458] data[490] data[491]}
  2506.1 {data[85] data[133] data[197]}
  2506.3 {data[128] data[192]}
  2506.4 {data[59] data[95] data[122] data[123] data[159] data[223] data[250]}
  2506.6 {data[264] data[456]}
  2507.7 {data[204]}
  2509.2 {data[195]}
  2518.3 {data[258]}
  2518.5 {data[131]}
  2520.7 {data[316] data[380] data[383]}
  2522.7 {data[14] data[18] data[20] data[30] data[31] data[35] data[40] data[46] data[50] data[52] data[75] data[78] data[82] data[84] data[99] data[103] data[104] data[110] data[114] data[116] data[142] data[146] data[148] data[163] data[168] data[178] data[180] data[181] data[189] data[206] data[210] data[212] data[213] data[227] data[231] data[232] data[242] data[243] data[244] data[245] data[246] data[253] data[268] data[272] data[297] data[304] data[305] data[312] data[318] data[332] data[336] data[368] data[369] data[376] data[400] data[412] data[432] data[433] data[440] data[446] data[464] data[476] data[489] data[492] data[496] data[497] data[504]}
  2523.1 {data[44]}
  2524.1 {data[66] data[341] data[389] data[453]}
  2524.4 {data[6] data[134]}
  2524.6 {data[388]}
  2524.7 {data[64]}
  2525.4 {data[447] data[511]}
  2525.5 {data[319]}
  2525.6 {data[387] data[451]}
  2525.8 {data[24] data[108] data[126] data[157] data[221] data[222] data[254]}
  2533.7 {data[94]}
  2535.7 {data[262] data[326] data[390] data[454]}
  2538.7 {data[56] data[120] data[184] data[248] data[287] data[502]}
  2538.9 {data[350] data[382] data[510]}
  2541.0 {data[300] data[364] data[478]}
  2541.7 {data[15] data[16] data[17] data[19] data[25] data[42] data[43] data[47] data[48] data[49] data[51] data[74] data[79] data[80] data[81] data[83] data[88] data[89] data[106] data[111] data[112] data[113] data[115] data[143] data[144] data[145] data[147] data[152] data[153] data[170] data[171] data[172] data[175] data[176] data[177] data[179] data[207] data[208] data[209] data[211] data[217] data[234] data[235] data[239] data[240] data[241] data[270] data[274] data[291] data[296] data[302] data[306] data[308] data[334] data[338] data[355] data[359] data[360] data[363] data[366] data[370] data[372] data[398] data[402] data[419] data[424] data[434] data[436] data[437] data[462] data[466] data[469] data[472] data[483] data[487] data[488] data[498] data[499] data[500] data[501]}
  2542.6 {data[0] data[10] data[13] data[70] data[77] data[141] data[198] data[202] data[205] data[394]}
  2554.9 {data[414]}
  2557.1 {data[314] data[315] data[351] data[378] data[379] data[415] data[442] data[479] data[506]}
  2557.4 {data[283] data[284] data[285] data[310] data[313] data[317] data[346] data[347] data[348] data[349] data[374] data[377] data[381] data[411] data[413] data[438] data[441] data[475] data[477] data[505]}
  2559.7 {data[107] data[216] data[256] data[269] data[271] data[275] data[281] data[282] data[299] data[303] data[307] data[333] data[335] data[339] data[342] data[344] data[345] data[367] data[371] data[385] data[397] data[399] data[403] data[406] data[408] data[409] data[410] data[428] data[429] data[431] data[435] data[449] data[461] data[463] data[467] data[470] data[473] data[474] data[493] data[495]}
}

set unit_output_budgets(jl2_victim_buf) {
  407.3 {req_op[0] req_op[1]}
  423.9 {req_txn[0] req_txn[1] req_txn[2] req_txn[3] req_txn[4]}
  424.3 {req_txn[5]}
  444.1 {dat_data[15] dat_data[16] dat_data[17] dat_data[18] dat_data[19] dat_data[20] dat_data[21] dat_data[22] dat_data[23] dat_data[24] dat_data[25]}
  495.2 {dat_data[246] dat_data[247] dat_data[248] dat_data[249] dat_data[250] dat_data[251] dat_data[252] dat_data[253] dat_data[254]}
  495.6 {dat_data[226] dat_data[227] dat_data[228] dat_data[229] dat_data[230] dat_data[231] dat_data[232] dat_data[233] dat_data[234] dat_data[235] dat_data[236] dat_data[237] dat_data[238] dat_data[239] dat_data[240] dat_data[241] dat_data[242] dat_data[243] dat_data[244] dat_data[245]}
  495.8 {dat_data[26] dat_data[27] dat_data[28] dat_data[29] dat_data[30] dat_data[31] dat_data[32] dat_data[33] dat_data[34] dat_data[35] dat_data[36] dat_data[37] dat_data[38] dat_data[39] dat_data[40] dat_data[41] dat_data[42] dat_data[43] dat_data[44] dat_data[45] dat_data[46] dat_data[47] dat_data[48] dat_data[49] dat_data[50] dat_data[51] dat_data[52] dat_data[53] dat_data[54] dat_data[55] dat_data[56] dat_data[57] dat_data[58] dat_data[59] dat_data[60] dat_data[61] dat_data[62] dat_data[63] dat_data[64] dat_data[65] dat_data[66] dat_data[67] dat_data[68] dat_data[69] dat_data[70] dat_data[71] dat_data[72] dat_data[73] dat_data[74] dat_data[75] dat_data[76] dat_data[77] dat_data[78] dat_data[79] dat_data[80] dat_data[81] dat_data[82] dat_data[83] dat_data[84] dat_data[85] dat_data[86] dat_data[87] dat_data[88] dat_data[89] dat_data[90] dat_data[91] dat_data[92] dat_data[93] dat_data[94] dat_data[95] dat_data[96] dat_data[97] dat_data[98] dat_data[99] dat_data[100] dat_data[101] dat_data[102] dat_data[103] dat_data[104] dat_data[105] dat_data[106] dat_data[107] dat_data[108] dat_data[109] dat_data[110] dat_data[111] dat_data[112] dat_data[113] dat_data[114] dat_data[115] dat_data[116] dat_data[117] dat_data[118] dat_data[119] dat_data[120] dat_data[121] dat_data[122] dat_data[123] dat_data[124] dat_data[125] dat_data[126] dat_data[127] dat_data[128] dat_data[129] dat_data[130] dat_data[131] dat_data[132] dat_data[133] dat_data[134] dat_data[135] dat_data[136] dat_data[137] dat_data[138] dat_data[139] dat_data[140] dat_data[141] dat_data[142] dat_data[143] dat_data[144] dat_data[145] dat_data[146] dat_data[147] dat_data[148] dat_data[149] dat_data[150] dat_data[151] dat_data[152] dat_data[153] dat_data[154] dat_data[155] dat_data[156] dat_data[157] dat_data[158] dat_data[159] dat_data[160] dat_data[161] dat_data[162] dat_data[163] dat_data[164] dat_data[165] dat_data[166] dat_data[167] dat_data[168] dat_data[169] dat_data[170] dat_data[171] dat_data[172] dat_data[173] dat_data[174] dat_data[175] dat_data[176] dat_data[177] dat_data[178] dat_data[179] dat_data[180] dat_data[181] dat_data[182] dat_data[183] dat_data[184] dat_data[185] dat_data[186] dat_data[187] dat_data[188] dat_data[189] dat_data[190] dat_data[191] dat_data[192] dat_data[193] dat_data[194] dat_data[195] dat_data[196] dat_data[197] dat_data[198] dat_data[199] dat_data[200] dat_data[201] dat_data[202] dat_data[203] dat_data[204] dat_data[205] dat_data[206] dat_data[207] dat_data[208] dat_data[209] dat_data[210] dat_data[211] dat_data[212] dat_data[213] dat_data[214] dat_data[215] dat_data[216] dat_data[217] dat_data[218] dat_data[219] dat_data[220] dat_data[221] dat_data[222] dat_data[223] dat_data[224] dat_data[225]}
  501.9 {dat_state[0]}
  509.9 {dat_state[2]}
  510.7 {dat_state[1]}
  540.9 {dat_data[4] dat_data[5]}
  541.0 {dat_data[6] dat_data[7] dat_data[8] dat_data[9] dat_data[10] dat_data[11] dat_data[12] dat_data[13] dat_data[14]}
  541.3 {dat_data[0] dat_data[1] dat_data[2] dat_data[3]}
  549.1 {dat_data[255]}
  554.2 {dat_txn[0]}
  554.6 {dat_txn[1] dat_txn[2] dat_txn[3] dat_txn[4]}
  563.0 {dat_txn[5]}
  650.2 {dat_beat}
  730.5 {req_op[2]}
  1122.0 {snp_data[*]}
  1363.0 {req_valid}
  1463.5 {err_type[0]}
  1633.7 {err_type[1]}
  1751.5 {err_line[41]}
  1761.1 {err_line[4] err_line[5] err_line[6] err_line[7] err_line[8] err_line[9] err_line[10] err_line[11] err_line[12] err_line[13] err_line[14] err_line[15] err_line[16] err_line[17] err_line[18] err_line[19] err_line[20] err_line[21] err_line[22] err_line[23] err_line[24] err_line[25] err_line[26] err_line[27] err_line[28] err_line[29] err_line[30] err_line[31] err_line[32] err_line[33] err_line[34] err_line[35] err_line[36] err_line[37] err_line[38] err_line[39] err_line[40]}
  1762.4 {err_line[0] err_line[1] err_line[2] err_line[3]}
  1792.7 {req_line[35]}
  1803.1 {req_line[38]}
  1803.5 {req_line[6]}
  1805.2 {req_line[40]}
  1806.2 {req_line[31]}
  1806.3 {req_line[22]}
  1806.4 {req_line[1]}
  1807.0 {req_line[25]}
  1807.8 {req_line[18]}
  1807.9 {req_line[37]}
  1808.3 {req_line[24]}
  1808.5 {req_line[7]}
  1808.8 {req_line[11]}
  1808.9 {req_line[3]}
  1809.2 {req_line[30]}
  1809.3 {req_line[2] req_line[13]}
  1809.5 {req_line[16]}
  1809.7 {req_line[0]}
  1810.0 {req_line[17]}
  1810.1 {req_line[33]}
  1810.7 {req_line[12]}
  1811.2 {req_line[27]}
  1811.4 {req_line[15]}
  1811.5 {req_line[19]}
  1811.6 {req_line[21]}
  1811.9 {req_line[28]}
  1812.0 {req_line[36]}
  1812.2 {req_line[8]}
  1812.4 {req_line[32]}
  1813.0 {req_line[9]}
  1813.2 {req_line[29]}
  1813.3 {req_line[20]}
  1814.2 {req_line[39]}
  1819.5 {req_line[34]}
  1820.7 {req_line[4]}
  1822.0 {req_line[26]}
  1822.6 {req_line[5]}
  1823.3 {req_line[41]}
  1825.4 {req_line[10]}
  1825.6 {req_line[14]}
  1827.3 {req_line[23]}
  1870.1 {busy_count[1]}
  1896.3 {dat_valid}
  1905.6 {busy_count[2]}
  1959.9 {dat_line[27]}
  1963.3 {dat_line[36]}
  1966.0 {dat_line[26]}
  1967.7 {dat_line[16]}
  1970.0 {dat_line[6]}
  1970.1 {dat_line[20]}
  1971.3 {dat_line[25]}
  1973.2 {dat_line[29]}
  1974.6 {dat_line[37]}
  1974.9 {dat_line[13]}
  1975.6 {dat_line[38]}
  1975.7 {dat_line[2] dat_line[12]}
  1976.0 {dat_line[8]}
  1976.6 {dat_line[24]}
  1976.7 {dat_line[7]}
  1977.2 {dat_line[19]}
  1978.1 {dat_line[40]}
  1978.5 {dat_line[34] dat_line[35]}
  1979.0 {dat_line[3]}
  1979.8 {dat_line[0]}
  1980.1 {dat_line[32]}
  1980.3 {dat_line[28]}
  1980.6 {dat_line[21]}
  1980.8 {dat_line[1]}
  1981.0 {dat_line[15]}
  1981.2 {dat_line[30]}
  1981.4 {dat_line[22]}
  1981.5 {dat_line[11]}
  1982.1 {dat_line[33] dat_line[41]}
  1982.2 {dat_line[17]}
  1982.3 {dat_line[10]}
  1982.4 {dat_line[5] dat_line[23]}
  1982.7 {dat_line[18]}
  1982.8 {dat_line[31]}
  1983.0 {dat_line[9] dat_line[14]}
  1983.1 {dat_line[39]}
  1984.2 {dat_line[4]}
  1989.1 {busy_count[3]}
  1989.9 {err_valid}
  2046.0 {busy_count[0]}
  2252.9 {valid_vec[6]}
  2260.8 {free_valid}
  2275.5 {valid_vec[2]}
  2286.7 {valid_vec[1]}
  2300.8 {valid_vec[5]}
  2324.8 {valid_vec[0]}
  2338.6 {valid_vec[3]}
  2339.0 {valid_vec[7]}
  2354.4 {valid_vec[4]}
  2405.1 {free_idx[0]}
  2414.1 {free_idx[2]}
  2414.9 {free_idx[1]}
  2452.3 {free_vec[1]}
  2453.4 {free_vec[3]}
  2454.9 {free_vec[2]}
  2456.5 {free_vec[5]}
  2463.3 {free_vec[6]}
  2463.6 {free_vec[0]}
  2474.1 {free_vec[7]}
  2523.2 {state_flat[21]}
  2524.6 {state_flat[22]}
  2527.8 {state_flat[18]}
  2529.6 {state_flat[20]}
  2538.4 {state_flat[23]}
  2538.7 {state_flat[15]}
  2540.5 {state_flat[11]}
  2540.7 {state_flat[9] state_flat[16]}
  2540.8 {state_flat[17]}
  2542.5 {state_flat[8]}
  2542.9 {state_flat[19]}
  2543.9 {state_flat[10]}
  2545.5 {state_flat[13]}
  2547.5 {state_flat[14]}
  2548.8 {state_flat[12]}
  2550.3 {free_vec[4]}
  2559.3 {state_flat[6]}
  2560.5 {state_flat[7]}
  2561.8 {data_vld_vec[6]}
  2562.7 {data_vld_vec[3] data_vld_vec[5]}
  2564.5 {data_vld_vec[1]}
  2565.1 {data_vld_vec[7]}
  2565.2 {data_vld_vec[0]}
  2566.9 {line_flat[137]}
  2567.7 {data_vld_vec[4] line_flat[102] line_flat[128]}
  2567.8 {line_flat[97] line_flat[160]}
  2568.0 {line_flat[117] line_flat[291]}
  2568.2 {line_flat[114]}
  2568.3 {line_flat[258] state_flat[5]}
  2568.5 {line_flat[126] line_flat[131]}
  2568.7 {data_vld_vec[2] line_flat[287] state_flat[3]}
  2568.8 {line_flat[335]}
  2568.9 {line_flat[270]}
  2569.0 {line_flat[90]}
  2569.2 {line_flat[87] line_flat[154] line_flat[157] line_flat[265]}
  2569.3 {line_flat[89] line_flat[142] line_flat[147] line_flat[268]}
  2569.4 {line_flat[130] line_flat[132] line_flat[149]}
  2569.5 {line_flat[143]}
  2569.7 {line_flat[120]}
  2569.9 {line_flat[333]}
  2570.0 {line_flat[286] line_flat[322]}
  2570.1 {line_flat[166]}
  2570.2 {line_flat[91] line_flat[95] line_flat[100] line_flat[105] line_flat[106] line_flat[108] line_flat[112] line_flat[113] line_flat[116] line_flat[119] line_flat[125] line_flat[141]}
  2570.3 {line_flat[101] line_flat[121] line_flat[123] line_flat[124] line_flat[134] line_flat[155] line_flat[158] line_flat[165] line_flat[244]}
  2570.4 {line_flat[159] line_flat[238] line_flat[261] line_flat[274]}
  2570.5 {line_flat[88]}
  2570.6 {line_flat[179]}
  2570.8 {line_flat[122]}
  2570.9 {line_flat[50] line_flat[85] line_flat[86]}
  2571.0 {line_flat[84] line_flat[103] line_flat[140] line_flat[216] line_flat[282] line_flat[298]}
  2571.1 {line_flat[266]}
  2571.2 {line_flat[44] line_flat[127] line_flat[129] line_flat[163] line_flat[167] line_flat[214] line_flat[252] line_flat[253] line_flat[254] line_flat[255] line_flat[256] line_flat[257] line_flat[292] line_flat[294] line_flat[295] line_flat[296] line_flat[297] line_flat[299] line_flat[300]}
  2571.3 {line_flat[139] line_flat[148]}
  2571.5 {line_flat[190]}
  2571.6 {line_flat[25]}
  2571.7 {line_flat[78] line_flat[242]}
  2571.8 {line_flat[232]}
  2572.0 {line_flat[96] line_flat[161] line_flat[168] line_flat[173] line_flat[279] line_flat[302] line_flat[303] line_flat[311] line_flat[313] line_flat[330]}
  2572.1 {line_flat[73] line_flat[79] line_flat[92] line_flat[93] line_flat[94] line_flat[98] line_flat[99] line_flat[104] line_flat[107] line_flat[109] line_flat[110] line_flat[111] line_flat[115] line_flat[133] line_flat[135] line_flat[136] line_flat[138] line_flat[144] line_flat[146] line_flat[150] line_flat[151] line_flat[153] line_flat[156] line_flat[162] line_flat[164] line_flat[200] line_flat[217] line_flat[221] line_flat[222] line_flat[223] line_flat[224] line_flat[228] line_flat[231] line_flat[234] line_flat[236] line_flat[237] line_flat[240] line_flat[241] line_flat[246] line_flat[248] line_flat[249] line_flat[259] line_flat[260] line_flat[263] line_flat[264] line_flat[267] line_flat[272] line_flat[273] line_flat[276] line_flat[278] line_flat[281] line_flat[283] line_flat[285] line_flat[289] line_flat[290] line_flat[293] line_flat[301] line_flat[304] line_flat[305] line_flat[306] line_flat[307] line_flat[308] line_flat[309] line_flat[310] line_flat[312] line_flat[314] line_flat[315] line_flat[316] line_flat[317] line_flat[318] line_flat[319] line_flat[321] line_flat[323] line_flat[324] line_flat[325] line_flat[326] line_flat[327] line_flat[329] line_flat[331] line_flat[332] line_flat[334]}
  2572.2 {line_flat[145] line_flat[152] line_flat[262] line_flat[269] line_flat[271] line_flat[275] line_flat[277] line_flat[280] line_flat[288] line_flat[320] line_flat[328]}
  2572.3 {state_flat[1]}
  2572.6 {line_flat[118] line_flat[182] line_flat[184] line_flat[189] line_flat[219] state_flat[2]}
  2572.7 {line_flat[3]}
  2572.8 {line_flat[81]}
  2572.9 {line_flat[0] line_flat[1] line_flat[2] line_flat[4] line_flat[5] line_flat[6] line_flat[45] line_flat[169] line_flat[171]}
  2573.0 {line_flat[170] line_flat[172] line_flat[174]}
  2573.1 {line_flat[42] line_flat[43] line_flat[46] line_flat[47] line_flat[48] line_flat[53] line_flat[183] line_flat[185] line_flat[191] line_flat[205] line_flat[209] line_flat[210] line_flat[211] line_flat[212] line_flat[213] line_flat[215]}
  2573.2 {line_flat[181] state_flat[0]}
  2574.0 {line_flat[11] line_flat[15] line_flat[22] line_flat[57] line_flat[80] line_flat[203]}
  2574.1 {line_flat[20] line_flat[62]}
  2574.2 {line_flat[7] line_flat[8] line_flat[9] line_flat[10] line_flat[12] line_flat[13] line_flat[14] line_flat[16] line_flat[18] line_flat[19] line_flat[21] line_flat[23] line_flat[24] line_flat[26] line_flat[27] line_flat[29] line_flat[30] line_flat[31] line_flat[32] line_flat[34] line_flat[35] line_flat[36] line_flat[38] line_flat[39] line_flat[40] line_flat[49] line_flat[51] line_flat[52] line_flat[54] line_flat[56] line_flat[58] line_flat[61] line_flat[64] line_flat[65] line_flat[66] line_flat[67] line_flat[69] line_flat[70] line_flat[71] line_flat[72] line_flat[74] line_flat[75] line_flat[82] line_flat[83] line_flat[175] line_flat[176] line_flat[178] line_flat[180] line_flat[186] line_flat[188] line_flat[192] line_flat[194] line_flat[195] line_flat[196] line_flat[198] line_flat[199] line_flat[201] line_flat[202] line_flat[208]}
  2574.3 {line_flat[17] line_flat[28] line_flat[33] line_flat[37] line_flat[41] line_flat[55] line_flat[59] line_flat[60] line_flat[63] line_flat[68] line_flat[76] line_flat[77] line_flat[177] line_flat[187] line_flat[193] line_flat[197] line_flat[204] line_flat[206] line_flat[207] line_flat[218] line_flat[220] line_flat[225] line_flat[226] line_flat[227] line_flat[229] line_flat[230] line_flat[233] line_flat[235] line_flat[239] line_flat[243] line_flat[245] line_flat[247] line_flat[250] line_flat[251] line_flat[284]}
  2582.1 {state_flat[4]}
}

set unit_input_budgets(jl2_snoop) {
  195.9 {vb_state_flat[4]}
  203.7 {vb_line_flat[17] vb_line_flat[28] vb_line_flat[33] vb_line_flat[37] vb_line_flat[41] vb_line_flat[55] vb_line_flat[59] vb_line_flat[60] vb_line_flat[63] vb_line_flat[68] vb_line_flat[76] vb_line_flat[77] vb_line_flat[177] vb_line_flat[187] vb_line_flat[193] vb_line_flat[197] vb_line_flat[204] vb_line_flat[206] vb_line_flat[207] vb_line_flat[218] vb_line_flat[220] vb_line_flat[225] vb_line_flat[226] vb_line_flat[227] vb_line_flat[229] vb_line_flat[230] vb_line_flat[233] vb_line_flat[235] vb_line_flat[239] vb_line_flat[243] vb_line_flat[245] vb_line_flat[247] vb_line_flat[250] vb_line_flat[251] vb_line_flat[284]}
  203.8 {vb_line_flat[7] vb_line_flat[8] vb_line_flat[9] vb_line_flat[10] vb_line_flat[12] vb_line_flat[13] vb_line_flat[14] vb_line_flat[16] vb_line_flat[18] vb_line_flat[19] vb_line_flat[21] vb_line_flat[23] vb_line_flat[24] vb_line_flat[26] vb_line_flat[27] vb_line_flat[29] vb_line_flat[30] vb_line_flat[31] vb_line_flat[32] vb_line_flat[34] vb_line_flat[35] vb_line_flat[36] vb_line_flat[38] vb_line_flat[39] vb_line_flat[40] vb_line_flat[49] vb_line_flat[51] vb_line_flat[52] vb_line_flat[54] vb_line_flat[56] vb_line_flat[58] vb_line_flat[61] vb_line_flat[64] vb_line_flat[65] vb_line_flat[66] vb_line_flat[67] vb_line_flat[69] vb_line_flat[70] vb_line_flat[71] vb_line_flat[72] vb_line_flat[74] vb_line_flat[75] vb_line_flat[82] vb_line_flat[83] vb_line_flat[175] vb_line_flat[176] vb_line_flat[178] vb_line_flat[180] vb_line_flat[186] vb_line_flat[188] vb_line_flat[192] vb_line_flat[194] vb_line_flat[195] vb_line_flat[196] vb_line_flat[198] vb_line_flat[199] vb_line_flat[201] vb_line_flat[202] vb_line_flat[208]}
  203.9 {vb_line_flat[20] vb_line_flat[62]}
  204.0 {vb_line_flat[11] vb_line_flat[15] vb_line_flat[22] vb_line_flat[57] vb_line_flat[80] vb_line_flat[203]}
  204.8 {vb_line_flat[181] vb_state_flat[0]}
  204.9 {vb_line_flat[42] vb_line_flat[43] vb_line_flat[46] vb_line_flat[47] vb_line_flat[48] vb_line_flat[53] vb_line_flat[183] vb_line_flat[185] vb_line_flat[191] vb_line_flat[205] vb_line_flat[209] vb_line_flat[210] vb_line_flat[211] vb_line_flat[212] vb_line_flat[213] vb_line_flat[215]}
  205.0 {vb_line_flat[170] vb_line_flat[172] vb_line_flat[174]}
  205.1 {vb_line_flat[0] vb_line_flat[1] vb_line_flat[2] vb_line_flat[4] vb_line_flat[5] vb_line_flat[6] vb_line_flat[45] vb_line_flat[169] vb_line_flat[171]}
  205.2 {vb_line_flat[81]}
  205.3 {vb_line_flat[3]}
  205.4 {vb_line_flat[118] vb_line_flat[182] vb_line_flat[184] vb_line_flat[189] vb_line_flat[219] vb_state_flat[2]}
  205.7 {vb_state_flat[1]}
  205.8 {vb_line_flat[145] vb_line_flat[152] vb_line_flat[262] vb_line_flat[269] vb_line_flat[271] vb_line_flat[275] vb_line_flat[277] vb_line_flat[280] vb_line_flat[288] vb_line_flat[320] vb_line_flat[328]}
  205.9 {vb_line_flat[73] vb_line_flat[79] vb_line_flat[92] vb_line_flat[93] vb_line_flat[94] vb_line_flat[98] vb_line_flat[99] vb_line_flat[104] vb_line_flat[107] vb_line_flat[109] vb_line_flat[110] vb_line_flat[111] vb_line_flat[115] vb_line_flat[133] vb_line_flat[135] vb_line_flat[136] vb_line_flat[138] vb_line_flat[144] vb_line_flat[146] vb_line_flat[150] vb_line_flat[151] vb_line_flat[153] vb_line_flat[156] vb_line_flat[162] vb_line_flat[164] vb_line_flat[200] vb_line_flat[217] vb_line_flat[221] vb_line_flat[222] vb_line_flat[223] vb_line_flat[224] vb_line_flat[228] vb_line_flat[231] vb_line_flat[234] vb_line_flat[236] vb_line_flat[237] vb_line_flat[240] vb_line_flat[241] vb_line_flat[246] vb_line_flat[248] vb_line_flat[249] vb_line_flat[259] vb_line_flat[260] vb_line_flat[263] vb_line_flat[264] vb_line_flat[267] vb_line_flat[272] vb_line_flat[273] vb_line_flat[276] vb_line_flat[278] vb_line_flat[281] vb_line_flat[283] vb_line_flat[285] vb_line_flat[289] vb_line_flat[290] vb_line_flat[293] vb_line_flat[301] vb_line_flat[304] vb_line_flat[305] vb_line_flat[306] vb_line_flat[307] vb_line_flat[308] vb_line_flat[309] vb_line_flat[310] vb_line_flat[312] vb_line_flat[314] vb_line_flat[315] vb_line_flat[316] vb_line_flat[317] vb_line_flat[318] vb_line_flat[319] vb_line_flat[321] vb_line_flat[323] vb_line_flat[324] vb_line_flat[325] vb_line_flat[326] vb_line_flat[327] vb_line_flat[329] vb_line_flat[331] vb_line_flat[332] vb_line_flat[334]}
  206.0 {vb_line_flat[96] vb_line_flat[161] vb_line_flat[168] vb_line_flat[173] vb_line_flat[279] vb_line_flat[302] vb_line_flat[303] vb_line_flat[311] vb_line_flat[313] vb_line_flat[330]}
  206.2 {vb_line_flat[232]}
  206.3 {vb_line_flat[78] vb_line_flat[242]}
  206.4 {vb_line_flat[25]}
  206.5 {vb_line_flat[190]}
  206.7 {vb_line_flat[139] vb_line_flat[148]}
  206.8 {vb_line_flat[44] vb_line_flat[127] vb_line_flat[129] vb_line_flat[163] vb_line_flat[167] vb_line_flat[214] vb_line_flat[252] vb_line_flat[253] vb_line_flat[254] vb_line_flat[255] vb_line_flat[256] vb_line_flat[257] vb_line_flat[292] vb_line_flat[294] vb_line_flat[295] vb_line_flat[296] vb_line_flat[297] vb_line_flat[299] vb_line_flat[300]}
  206.9 {vb_line_flat[266]}
  207.0 {vb_line_flat[84] vb_line_flat[103] vb_line_flat[140] vb_line_flat[216] vb_line_flat[282] vb_line_flat[298]}
  207.1 {vb_line_flat[50] vb_line_flat[85] vb_line_flat[86]}
  207.2 {vb_line_flat[122]}
  207.4 {vb_line_flat[179]}
  207.5 {vb_line_flat[88]}
  207.6 {vb_line_flat[159] vb_line_flat[238] vb_line_flat[261] vb_line_flat[274]}
  207.7 {vb_line_flat[101] vb_line_flat[121] vb_line_flat[123] vb_line_flat[124] vb_line_flat[134] vb_line_flat[155] vb_line_flat[158] vb_line_flat[165] vb_line_flat[244]}
  207.8 {vb_line_flat[91] vb_line_flat[95] vb_line_flat[100] vb_line_flat[105] vb_line_flat[106] vb_line_flat[108] vb_line_flat[112] vb_line_flat[113] vb_line_flat[116] vb_line_flat[119] vb_line_flat[125] vb_line_flat[141]}
  207.9 {vb_line_flat[166]}
  208.0 {vb_line_flat[286] vb_line_flat[322]}
  208.1 {vb_line_flat[333]}
  208.3 {vb_line_flat[120]}
  208.5 {vb_line_flat[143]}
  208.6 {vb_line_flat[130] vb_line_flat[132] vb_line_flat[149]}
  208.7 {vb_line_flat[89] vb_line_flat[142] vb_line_flat[147] vb_line_flat[268]}
  208.8 {vb_line_flat[87] vb_line_flat[154] vb_line_flat[157] vb_line_flat[265]}
  209.0 {vb_line_flat[90]}
  209.1 {vb_line_flat[270]}
  209.2 {vb_line_flat[335]}
  209.3 {vb_data_vld_vec[2] vb_line_flat[287] vb_state_flat[3]}
  209.5 {vb_line_flat[126] vb_line_flat[131]}
  209.7 {vb_line_flat[258] vb_state_flat[5]}
  209.8 {vb_line_flat[114]}
  210.0 {vb_line_flat[117] vb_line_flat[291]}
  210.2 {vb_line_flat[97] vb_line_flat[160]}
  210.3 {vb_data_vld_vec[4] vb_line_flat[102] vb_line_flat[128]}
  211.1 {vb_line_flat[137]}
  212.8 {vb_data_vld_vec[0]}
  212.9 {vb_data_vld_vec[7]}
  213.5 {vb_data_vld_vec[1]}
  215.3 {vb_data_vld_vec[3] vb_data_vld_vec[5]}
  216.2 {vb_data_vld_vec[6]}
  217.5 {vb_state_flat[7]}
  218.7 {vb_state_flat[6]}
  219.1 {tag_wr_row[50]}
  219.3 {tag_wr_row[59]}
  219.7 {tag_wr_row[58]}
  219.8 {tag_wr_row[54] tag_wr_row[70]}
  220.1 {tag_wr_row[56]}
  220.3 {tag_wr_row[61] tag_wr_row[94]}
  220.4 {tag_wr_row[63] tag_wr_row[105]}
  220.5 {tag_wr_row[52] tag_wr_row[83]}
  220.7 {tag_wr_row[126]}
  220.8 {tag_wr_row[74] tag_wr_row[100]}
  220.9 {tag_wr_row[42] tag_wr_row[91] tag_wr_row[119]}
  221.0 {tag_wr_row[64] tag_wr_row[75] tag_wr_row[97]}
  221.3 {tag_wr_row[95] tag_wr_row[134]}
  221.4 {tag_wr_row[45] tag_wr_row[128] tag_wr_row[139]}
  221.5 {tag_wr_row[69] tag_wr_row[96] tag_wr_row[106]}
  221.6 {tag_wr_row[67]}
  221.7 {tag_wr_row[57] tag_wr_row[147]}
  221.8 {tag_wr_row[79]}
  221.9 {tag_wr_row[138] tag_wr_row[144]}
  222.0 {tag_wr_row[65] tag_wr_row[82]}
  222.1 {tag_wr_row[68] tag_wr_row[73] tag_wr_row[104] tag_wr_row[133]}
  222.2 {tag_wr_row[5] tag_wr_row[55] tag_wr_row[102] tag_wr_row[107]}
  222.4 {tag_wr_row[11] tag_wr_row[130]}
  222.5 {tag_wr_row[142]}
  222.6 {tag_wr_row[98] tag_wr_row[132] tag_wr_row[136]}
  222.7 {tag_wr_row[113]}
  222.8 {tag_wr_row[23] tag_wr_row[48] tag_wr_row[111]}
  222.9 {iq_line_flat[236] tag_wr_row[21] tag_wr_row[35] tag_wr_row[101]}
  223.1 {tag_wr_row[120] tag_wr_row[131]}
  223.2 {iq_line_flat[223] iq_line_flat[240] tag_wr_row[26] tag_wr_row[44] tag_wr_row[137]}
  223.3 {tag_wr_row[47] tag_wr_row[85] tag_wr_row[92] tag_wr_row[140]}
  223.4 {tag_wr_row[103]}
  223.5 {iq_line_flat[248] tag_wr_row[28] tag_wr_row[37]}
  223.6 {iq_line_flat[73] tag_wr_row[146]}
  223.7 {iq_valid_vec[6] tag_wr_row[22] tag_wr_row[72] tag_wr_row[122]}
  223.8 {tag_wr_row[145] tag_wr_row[150]}
  224.0 {iq_line_flat[244] tag_wr_row[30] tag_wr_row[33] tag_wr_row[84]}
  224.1 {iq_line_flat[217]}
  224.2 {iq_line_flat[218] tag_wr_row[4] tag_wr_row[27]}
  224.3 {tag_wr_row[99]}
  224.4 {iq_line_flat[235] tag_wr_row[62] tag_wr_row[135]}
  224.5 {iq_line_flat[222] tag_wr_row[112]}
  224.6 {tag_wr_row[20]}
  224.7 {iq_line_flat[215] tag_wr_row[6]}
  224.8 {tag_wr_row[13] tag_wr_row[141]}
  224.9 {iq_line_flat[234] tag_wr_row[14] tag_wr_row[109] tag_wr_row[123]}
  225.2 {tag_wr_row[3]}
  225.3 {tag_wr_row[12] tag_wr_row[29]}
  225.4 {tag_wr_row[18] tag_wr_row[121]}
  225.7 {iq_line_flat[225] tag_wr_row[88]}
  225.9 {tag_wr_row[46] tag_wr_row[127]}
  226.0 {tag_wr_row[15] tag_wr_row[148]}
  226.2 {tag_wr_row[49]}
  226.3 {tag_wr_row[125]}
  226.4 {tag_wr_row[31]}
  226.5 {tag_wr_row[36]}
  226.7 {tag_wr_row[41] tag_wr_row[129]}
  227.0 {tag_wr_row[32]}
  227.5 {iq_valid_vec[1]}
  227.7 {tag_wr_row[34]}
  227.8 {tag_wr_row[10]}
  228.0 {iq_valid_vec[2] tag_wr_row[87] tag_wr_row[110]}
  228.1 {tag_wr_row[9]}
  228.2 {tag_wr_row[43]}
  228.3 {tag_wr_row[86]}
  228.4 {tag_wr_row[60]}
  228.6 {tag_wr_row[7]}
  228.8 {tag_wr_row[90]}
  229.0 {iq_line_flat[228]}
  229.2 {vb_state_flat[12]}
  229.6 {tag_wr_row[80]}
  229.8 {iq_valid_vec[5]}
  229.9 {tag_wr_row[151]}
  230.0 {iq_valid_vec[0]}
  230.1 {tag_wr_row[149]}
  230.2 {tag_wr_row[93]}
  230.3 {tag_wr_row[53]}
  230.4 {tag_wr_row[89]}
  230.5 {tag_wr_row[66] vb_state_flat[14]}
  231.5 {tag_wr_row[25]}
  231.7 {tag_wr_row[8]}
  232.0 {iq_line_flat[249]}
  232.1 {tag_wr_row[118]}
  232.3 {tag_wr_row[124]}
  232.5 {vb_state_flat[13]}
  233.4 {iq_valid_vec[4]}
  233.7 {tag_wr_row[17]}
  233.9 {tag_wr_row[24]}
  234.1 {vb_state_flat[10]}
  234.9 {iq_valid_vec[7]}
  235.1 {vb_state_flat[19]}
  235.5 {vb_state_flat[8]}
  237.2 {vb_state_flat[17]}
  237.3 {vb_state_flat[9] vb_state_flat[16]}
  237.5 {vb_state_flat[11]}
  239.0 {iq_valid_vec[3]}
  239.3 {vb_state_flat[15]}
  239.6 {vb_state_flat[23]}
  244.2 {iq_line_flat[254] iq_line_flat[287]}
  244.3 {iq_line_flat[271]}
  244.4 {iq_line_flat[2]}
  244.5 {iq_line_flat[260] iq_line_flat[265]}
  244.6 {iq_line_flat[259] iq_line_flat[285]}
  244.8 {iq_line_flat[289]}
  245.0 {iq_line_flat[264]}
  245.3 {iq_line_flat[273]}
  245.4 {iq_line_flat[82]}
  245.5 {iq_line_flat[108]}
  245.6 {iq_line_flat[78]}
  245.7 {iq_line_flat[214] iq_line_flat[279]}
  245.8 {iq_line_flat[46] iq_line_flat[69]}
  245.9 {iq_line_flat[5] iq_line_flat[269]}
  246.0 {iq_line_flat[7] iq_line_flat[116]}
  246.1 {iq_line_flat[36] iq_line_flat[121] iq_line_flat[124]}
  246.3 {iq_line_flat[32] iq_line_flat[84] iq_line_flat[85] iq_line_flat[107] iq_line_flat[113]}
  246.4 {iq_line_flat[81] iq_line_flat[93] iq_line_flat[99] iq_line_flat[247] iq_line_flat[256] iq_line_flat[286]}
  246.6 {iq_line_flat[74]}
  246.7 {iq_line_flat[0] iq_line_flat[25]}
  246.8 {iq_line_flat[53] iq_line_flat[68]}
  246.9 {iq_line_flat[15]}
  247.0 {iq_line_flat[17]}
  247.2 {iq_line_flat[13] iq_line_flat[22] iq_line_flat[67] iq_line_flat[216]}
  247.3 {iq_line_flat[111]}
  247.4 {iq_line_flat[114] iq_line_flat[226]}
  247.6 {iq_line_flat[20] iq_line_flat[66] iq_line_flat[102]}
  247.7 {iq_line_flat[92]}
  247.8 {iq_line_flat[238]}
  248.1 {iq_line_flat[230] iq_line_flat[242] iq_line_flat[276]}
  248.2 {iq_line_flat[83]}
  248.3 {iq_line_flat[160] iq_line_flat[282]}
  248.4 {iq_line_flat[65] iq_line_flat[86] iq_line_flat[98] vb_state_flat[20]}
  248.5 {iq_line_flat[71] iq_line_flat[134] iq_line_flat[278]}
  248.6 {iq_line_flat[75] iq_line_flat[95] iq_line_flat[103] iq_line_flat[284] iq_line_flat[292]}
  248.7 {iq_line_flat[119] iq_line_flat[231] iq_line_flat[255]}
  248.8 {tag_wr_row[117]}
  248.9 {iq_line_flat[79] iq_line_flat[133] iq_line_flat[165] iq_line_flat[291]}
  249.0 {iq_line_flat[253] iq_line_flat[277] iq_line_flat[290] tag_wr_row[143]}
  249.1 {iq_line_flat[261] iq_line_flat[266]}
  249.2 {iq_line_flat[23] iq_line_flat[132] iq_line_flat[143] iq_line_flat[272] iq_line_flat[274]}
  249.3 {iq_line_flat[153] iq_line_flat[191]}
  249.4 {iq_line_flat[54] iq_line_flat[109] iq_line_flat[122] iq_line_flat[149] iq_line_flat[246]}
  249.5 {iq_line_flat[49]}
  249.6 {iq_line_flat[52] iq_line_flat[193] iq_line_flat[280]}
  249.7 {iq_line_flat[130] iq_line_flat[159] iq_line_flat[176] iq_line_flat[227]}
  249.8 {iq_line_flat[44] iq_line_flat[56] iq_line_flat[60] iq_line_flat[91] iq_line_flat[125] iq_line_flat[175] iq_line_flat[263] iq_line_flat[267]}
  249.9 {iq_line_flat[28] iq_line_flat[31] iq_line_flat[96] iq_line_flat[97] iq_line_flat[207]}
  250.0 {iq_line_flat[43] iq_line_flat[72] iq_line_flat[88] iq_line_flat[177]}
  250.1 {iq_line_flat[37] iq_line_flat[40] iq_line_flat[77] iq_line_flat[154] iq_line_flat[178] iq_line_flat[213]}
  250.2 {iq_line_flat[50] iq_line_flat[115] iq_line_flat[127] iq_line_flat[257] vb_state_flat[18]}
  250.3 {iq_line_flat[4] iq_line_flat[27] iq_line_flat[87] iq_line_flat[94] iq_line_flat[151] iq_line_flat[188] iq_line_flat[252]}
  250.4 {iq_line_flat[62] iq_line_flat[118] iq_line_flat[171] iq_line_flat[192]}
  250.5 {iq_line_flat[48] iq_line_flat[55] iq_line_flat[221] iq_line_flat[299]}
  250.6 {iq_line_flat[167]}
  250.7 {iq_line_flat[3] iq_line_flat[19] iq_line_flat[33] iq_line_flat[41] iq_line_flat[47] iq_line_flat[89] iq_line_flat[117] iq_line_flat[131] iq_line_flat[157] iq_line_flat[283]}
  250.8 {iq_line_flat[76] iq_line_flat[101] iq_line_flat[211] iq_line_flat[219] iq_line_flat[241]}
  250.9 {iq_line_flat[1] iq_line_flat[42] iq_line_flat[80]}
  251.0 {iq_line_flat[39] iq_line_flat[70] iq_line_flat[281]}
  251.1 {iq_line_flat[64] iq_line_flat[147] iq_line_flat[161] iq_line_flat[210] iq_line_flat[293]}
  251.2 {iq_line_flat[112] iq_line_flat[120]}
  251.3 {iq_line_flat[196] iq_line_flat[319] iq_line_flat[325] iq_line_flat[333]}
  251.4 {iq_line_flat[30] iq_line_flat[204] iq_line_flat[301]}
  251.5 {iq_line_flat[9] iq_line_flat[135] iq_line_flat[145] iq_line_flat[156] iq_line_flat[275] iq_line_flat[306]}
  251.6 {iq_line_flat[18] iq_line_flat[24] iq_line_flat[186] iq_line_flat[251] iq_line_flat[295] iq_line_flat[313]}
  251.7 {iq_line_flat[10] iq_line_flat[21] iq_line_flat[199] iq_line_flat[212]}
  251.8 {iq_line_flat[126] iq_line_flat[202] iq_line_flat[239] iq_line_flat[303] iq_line_flat[317] iq_line_flat[318] iq_line_flat[331]}
  251.9 {iq_line_flat[59] iq_line_flat[139] iq_line_flat[158] iq_line_flat[310] iq_line_flat[330]}
  252.0 {iq_line_flat[51] iq_line_flat[297] iq_line_flat[308] iq_line_flat[324]}
  252.1 {iq_line_flat[268] iq_line_flat[320] iq_line_flat[332]}
  252.2 {iq_line_flat[323]}
  252.3 {iq_line_flat[129]}
  252.4 {iq_line_flat[58]}
  252.5 {iq_line_flat[148]}
  252.6 {iq_line_flat[16] iq_line_flat[142] iq_line_flat[170] iq_line_flat[326]}
  252.8 {iq_line_flat[45] iq_line_flat[57] iq_line_flat[63] iq_line_flat[90] iq_line_flat[208] iq_line_flat[305]}
  252.9 {iq_line_flat[141] iq_line_flat[155] iq_line_flat[237]}
  253.0 {iq_line_flat[11] iq_line_flat[169]}
  253.1 {iq_line_flat[110] iq_line_flat[243]}
  253.2 {iq_line_flat[174]}
  253.3 {iq_line_flat[138] iq_line_flat[146] iq_line_flat[182] iq_line_flat[307]}
  253.4 {vb_state_flat[22]}
  253.5 {iq_line_flat[104] iq_line_flat[190]}
  253.6 {iq_line_flat[61] iq_line_flat[136]}
  253.7 {iq_line_flat[172]}
  253.8 {iq_line_flat[123] iq_line_flat[128]}
  253.9 {iq_line_flat[180]}
  254.1 {iq_line_flat[100] iq_line_flat[197]}
  254.2 {iq_line_flat[137] iq_line_flat[201]}
  254.3 {iq_line_flat[150]}
  254.5 {iq_line_flat[168] iq_line_flat[187] iq_line_flat[198] tag_wr_row[77] tag_wr_row[78]}
  254.7 {iq_line_flat[262]}
  254.8 {iq_line_flat[270] iq_line_flat[288] vb_state_flat[21]}
  254.9 {iq_line_flat[140] iq_line_flat[179] iq_line_flat[296]}
  255.0 {iq_line_flat[328]}
  255.1 {iq_line_flat[8] iq_line_flat[300]}
  255.2 {iq_line_flat[105] iq_line_flat[106]}
  255.3 {iq_line_flat[26] tag_wr_row[76]}
  255.4 {iq_line_flat[224] iq_line_flat[309]}
  255.6 {iq_line_flat[194] iq_line_flat[245] iq_line_flat[294] iq_line_flat[304]}
  255.7 {iq_line_flat[6] iq_line_flat[35] iq_line_flat[220]}
  255.9 {iq_line_flat[181] iq_line_flat[322] iq_line_flat[327]}
  256.1 {tag_wr_row[38]}
  256.2 {iq_line_flat[164] iq_line_flat[209]}
  256.3 {iq_line_flat[206] iq_line_flat[250]}
  256.4 {tag_wr_row[39] tag_wr_row[116]}
  256.5 {tag_wr_row[40]}
  256.6 {iq_line_flat[302]}
  256.7 {iq_line_flat[166] iq_line_flat[232]}
  256.8 {iq_line_flat[12] iq_line_flat[185] iq_line_flat[316] tag_wr_row[115]}
  256.9 {iq_line_flat[29] iq_line_flat[229] iq_line_flat[233]}
  257.0 {iq_line_flat[14] iq_line_flat[311] tag_wr_row[114]}
  257.2 {iq_line_flat[329]}
  257.3 {iq_line_flat[195] iq_line_flat[203]}
  257.4 {iq_line_flat[334]}
  257.6 {iq_line_flat[298]}
  257.8 {iq_line_flat[315]}
  257.9 {iq_line_flat[205]}
  258.1 {tag_wr_row[0] tag_wr_row[1]}
  258.2 {iq_line_flat[184] iq_line_flat[189]}
  258.6 {tag_wr_row[2]}
  258.8 {iq_line_flat[200]}
  259.0 {iq_line_flat[34]}
  259.5 {iq_line_flat[163]}
  259.6 {iq_line_flat[321]}
  259.7 {iq_line_flat[144]}
  259.8 {iq_line_flat[38]}
  260.1 {iq_line_flat[162]}
  261.0 {iq_line_flat[312]}
  261.2 {iq_line_flat[183]}
  261.4 {iq_line_flat[152]}
  261.6 {iq_line_flat[173]}
  262.2 {iq_line_flat[314]}
  263.0 {iq_line_flat[258]}
  263.1 {iq_line_flat[335]}
  271.6 {tag_wr_row[81]}
  271.7 {tag_wr_row[108]}
  273.2 {tag_wr_row[71]}
  273.3 {tag_wr_row[51]}
  274.2 {tag_wr_row[19]}
  274.4 {tag_wr_row[16]}
  419.0 {snp_in_valid}
  423.6 {vb_valid_vec[4]}
  439.0 {vb_valid_vec[7]}
  439.4 {vb_valid_vec[3]}
  446.1 {tag_wr_set[5]}
  446.7 {tag_wr_set[3]}
  447.3 {tag_wr_set[6]}
  447.8 {tag_wr_set[2]}
  453.2 {vb_valid_vec[0]}
  459.8 {tag_wr_set[0]}
  461.0 {tag_wr_set[4]}
  462.1 {tag_wr_set[1]}
  477.2 {vb_valid_vec[5]}
  491.3 {vb_valid_vec[1]}
  502.5 {vb_valid_vec[2]}
  525.1 {vb_valid_vec[6]}
  570.8 {snp_done_entry[1]}
  574.0 {snp_done_entry[0]}
  641.8 {snp_done_redo}
  656.3 {tag_snp_rd_row[85]}
  656.9 {tag_snp_rd_row[90]}
  658.1 {tag_snp_rd_row[108]}
  659.7 {tag_snp_rd_row[109]}
  661.1 {tag_snp_rd_row[23]}
  661.6 {tag_snp_rd_row[18]}
  662.9 {tag_snp_rd_row[26]}
  663.4 {tag_snp_rd_row[34]}
  664.3 {tag_snp_rd_row[112]}
  664.6 {tag_snp_rd_row[20]}
  664.7 {tag_snp_rd_row[13]}
  665.5 {tag_snp_rd_row[98]}
  665.6 {tag_snp_rd_row[110]}
  666.3 {tag_snp_rd_row[37]}
  667.1 {tag_snp_rd_row[19]}
  668.0 {tag_snp_rd_row[92]}
  668.1 {tag_snp_rd_row[100]}
  668.8 {tag_snp_rd_row[93]}
  669.3 {tag_snp_rd_row[56]}
  669.5 {tag_snp_rd_row[145]}
  669.9 {tag_snp_rd_row[70] tag_snp_rd_row[137]}
  671.6 {tag_snp_rd_row[83] tag_snp_rd_row[101]}
  672.9 {tag_snp_rd_row[72] tag_snp_rd_row[96]}
  673.0 {tag_snp_rd_row[124]}
  673.1 {tag_snp_rd_row[144]}
  673.2 {tag_snp_rd_row[94]}
  673.3 {tag_snp_rd_row[14]}
  673.5 {tag_snp_rd_row[88]}
  673.6 {tag_snp_rd_row[51] tag_snp_rd_row[148]}
  674.1 {tag_snp_rd_row[75]}
  674.3 {tag_snp_rd_row[135]}
  674.5 {tag_snp_rd_row[59]}
  674.6 {tag_snp_rd_row[134]}
  674.7 {tag_snp_rd_row[52] tag_snp_rd_row[97]}
  674.9 {tag_snp_rd_row[87] tag_snp_rd_row[125] tag_snp_rd_row[149]}
  675.0 {tag_snp_rd_row[82]}
  675.2 {tag_snp_rd_row[128]}
  675.5 {tag_snp_rd_row[63] tag_snp_rd_row[126]}
  675.6 {tag_snp_rd_row[60]}
  675.7 {tag_snp_rd_row[130]}
  675.8 {tag_snp_rd_row[66] tag_snp_rd_row[136]}
  675.9 {tag_snp_rd_row[67]}
  676.0 {tag_snp_rd_row[73]}
  676.1 {tag_snp_rd_row[143]}
  676.2 {tag_snp_rd_row[50]}
  676.4 {tag_snp_rd_row[151]}
  676.5 {tag_snp_rd_row[102]}
  676.6 {tag_snp_rd_row[64]}
  676.8 {tag_snp_rd_row[104] tag_snp_rd_row[150]}
  677.1 {tag_snp_rd_row[28]}
  677.5 {tag_snp_rd_row[5] tag_snp_rd_row[62]}
  677.7 {tag_snp_rd_row[99]}
  678.1 {tag_snp_rd_row[27]}
  678.2 {tag_snp_rd_row[84] tag_snp_rd_row[142]}
  678.7 {tag_snp_rd_row[103]}
  679.0 {tag_snp_rd_row[58] tag_snp_rd_row[105]}
  679.2 {tag_snp_rd_row[57]}
  679.5 {tag_snp_rd_row[41]}
  679.6 {tag_snp_rd_row[4]}
  679.9 {tag_snp_rd_row[46]}
  680.1 {tag_snp_rd_row[22]}
  680.3 {tag_snp_rd_row[106]}
  680.5 {tag_snp_rd_row[9] tag_snp_rd_row[79] tag_snp_rd_row[117]}
  680.7 {tag_snp_rd_row[122]}
  680.9 {tag_snp_rd_row[35]}
  681.7 {tag_snp_rd_row[45]}
  681.8 {tag_snp_rd_row[29] tag_snp_rd_row[121]}
  682.2 {tag_snp_rd_row[53]}
  682.3 {tag_snp_rd_row[32] tag_snp_rd_row[141]}
  682.4 {tag_snp_rd_row[111]}
  682.6 {tag_snp_rd_row[65]}
  682.9 {tag_snp_rd_row[91]}
  683.3 {tag_snp_rd_row[16]}
  683.6 {tag_snp_rd_row[3] tag_snp_rd_row[10]}
  683.7 {tag_snp_rd_row[25] tag_snp_rd_row[129]}
  685.1 {tag_snp_rd_row[8]}
  687.2 {tag_snp_rd_row[24]}
  689.8 {tag_snp_rd_row[21]}
  689.9 {tag_snp_rd_row[43]}
  690.0 {tag_snp_rd_row[139]}
  690.4 {tag_snp_rd_row[74]}
  690.6 {tag_snp_rd_row[140]}
  690.8 {tag_snp_rd_row[33]}
  692.2 {tag_snp_rd_row[6] tag_snp_rd_row[68]}
  692.3 {tag_snp_rd_row[86]}
  692.4 {tag_snp_rd_row[146]}
  693.1 {tag_snp_rd_row[118]}
  693.5 {tag_snp_rd_row[48]}
  693.7 {tag_snp_rd_row[15] tag_snp_rd_row[107] tag_snp_rd_row[132]}
  693.9 {tag_snp_rd_row[1] tag_snp_rd_row[115]}
  694.2 {tag_snp_rd_row[2] tag_snp_rd_row[44] tag_snp_rd_row[116]}
  694.3 {tag_snp_rd_row[12] tag_snp_rd_row[36] tag_snp_rd_row[69] tag_snp_rd_row[120]}
  694.4 {tag_snp_rd_row[39] tag_snp_rd_row[80]}
  694.7 {tag_snp_rd_row[40]}
  695.0 {tag_snp_rd_row[95]}
  695.4 {tag_snp_rd_row[89]}
  695.8 {tag_snp_rd_row[81]}
  696.1 {tag_snp_rd_row[31]}
  696.2 {tag_snp_rd_row[113]}
  696.4 {tag_snp_rd_row[61] tag_snp_rd_row[123]}
  697.0 {tag_snp_rd_row[11]}
  697.2 {tag_snp_rd_row[17]}
  697.4 {tag_snp_rd_row[47]}
  697.5 {tag_snp_rd_row[7] tag_snp_rd_row[127]}
  697.8 {tag_snp_rd_row[54]}
  697.9 {tag_snp_rd_row[55]}
  698.1 {tag_snp_rd_row[119]}
  698.7 {tag_snp_rd_row[30]}
  699.2 {tag_snp_rd_row[138]}
  699.3 {tag_snp_rd_row[42]}
  699.5 {tag_snp_rd_row[147]}
  700.0 {tag_snp_rd_row[49]}
  700.1 {tag_snp_rd_row[71]}
  701.1 {tag_snp_rd_row[77]}
  701.4 {tag_snp_rd_row[0]}
  701.5 {tag_snp_rd_row[78]}
  705.0 {tag_snp_rd_row[38] tag_snp_rd_row[133]}
  705.1 {tag_snp_rd_row[131]}
  705.5 {tag_snp_rd_row[114]}
  708.3 {tag_snp_rd_row[76]}
  730.2 {snp_done_entry[2]}
  789.0 {snp_in_line[3]}
  792.5 {snp_in_line[1]}
  798.4 {snp_in_line[4]}
  941.0 {snp_in_line[0] snp_in_line[2] snp_in_line[5] snp_in_line[6]}
  1008.4 {snp_data[67]}
  1009.3 {snp_data[323]}
  1016.7 {snp_data[289]}
  1024.3 {snp_data[257]}
  1024.4 {snp_data[321]}
  1025.9 {snp_data[324]}
  1031.1 {snp_data[260]}
  1034.7 {snp_data[395]}
  1035.1 {snp_data[459]}
  1038.0 {snp_data[76]}
  1039.2 {snp_data[12]}
  1049.6 {snp_data[236]}
  1055.0 {snp_data[418]}
  1055.9 {snp_data[396]}
  1056.4 {snp_data[460]}
  1057.5 {snp_data[482]}
  1062.2 {snp_data[331]}
  1063.2 {snp_data[267]}
  1072.4 {snp_data[384]}
  1072.9 {snp_data[448]}
  1073.5 {snp_data[450]}
  1074.3 {snp_data[386]}
  1083.4 {snp_data[140]}
  1086.4 {snp_data[286]}
  1090.4 {snp_data[457]}
  1091.2 {snp_data[393]}
  1094.0 {snp_data[132]}
  1100.1 {snp_data[509]}
  1103.4 {snp_data[445]}
  1127.2 {tag_wr_en}
  1136.1 {snp_data[196]}
  1138.3 {snp_data[2]}
  1139.5 {snp_data[190]}
  1140.0 {snp_data[322]}
  1144.3 {snp_data[204]}
  1204.0 {snp_data_entry[1]}
  1211.6 {snp_done_data}
  1215.8 {snp_data_entry[2]}
  1254.9 {snp_data_entry[0]}
  1322.0 {snp_data_valid}
  1336.8 {iq_full}
  1386.5 {snp_in_line[41]}
  1390.9 {snp_in_line[11]}
  1405.1 {snp_done_valid}
  1405.8 {snp_in_op}
  1409.0 {snp_in_line[39]}
  1409.7 {snp_in_line[7] snp_in_line[9] snp_in_line[13] snp_in_line[14] snp_in_line[15] snp_in_line[16] snp_in_line[17] snp_in_line[18] snp_in_line[19] snp_in_line[21] snp_in_line[22] snp_in_line[23] snp_in_line[24] snp_in_line[25] snp_in_line[27] snp_in_line[28] snp_in_line[29] snp_in_line[30] snp_in_line[31] snp_in_line[32] snp_in_line[36] snp_in_line[37] snp_in_line[38] snp_in_line[40]}
  1410.3 {snp_in_line[8] snp_in_line[10] snp_in_line[12] snp_in_line[20] snp_in_line[26] snp_in_line[33] snp_in_line[34] snp_in_line[35]}
  1452.9 {snp_in_txn[7]}
  1457.8 {snp_in_txn[0] snp_in_txn[1] snp_in_txn[2] snp_in_txn[3] snp_in_txn[4] snp_in_txn[5] snp_in_txn[6]}
  1528.3 {snp_done_state[0]}
  1609.5 {snp_done_state[1]}
  1641.7 {snp_dat_sent}
  1656.0 {vb_snp_data[*]}
  1782.4 {snp_done_dirty}
  1809.8 {snp_data[263] snp_data[327] snp_data[356] snp_data[391] snp_data[421] snp_data[455] snp_data[485]}
  1810.5 {snp_data[293]}
  1810.7 {snp_data[357]}
  1811.2 {snp_data[292] snp_data[420] snp_data[484]}
  1811.6 {snp_data[276] snp_data[340] snp_data[404] snp_data[468]}
  1814.0 {snp_data[63] snp_data[127]}
  1814.9 {snp_data[5] snp_data[60] snp_data[69] snp_data[124]}
  1840.5 {snp_data[320]}
  1873.1 {snp_data[273] snp_data[279] snp_data[337] snp_data[343] snp_data[401] snp_data[407] snp_data[465] snp_data[471]}
  1873.5 {snp_data[229]}
  1874.1 {snp_data[255]}
  1874.2 {snp_data[228]}
  1875.3 {snp_data[261]}
  1876.1 {snp_data[325]}
  1876.3 {snp_data[71] snp_data[135] snp_data[199]}
  1876.5 {snp_data[165]}
  1876.6 {snp_data[100] snp_data[164]}
  1876.7 {snp_data[191]}
  1876.8 {snp_data[37]}
  1877.0 {snp_data[7] snp_data[101]}
  1877.1 {snp_data[36]}
  1878.2 {snp_data[137] snp_data[201]}
  1891.3 {snp_data[8] snp_data[72] snp_data[200]}
  1891.6 {snp_data[1] snp_data[65]}
  1891.8 {snp_data[26] snp_data[27] snp_data[28] snp_data[29] snp_data[33] snp_data[54] snp_data[57] snp_data[58] snp_data[61] snp_data[86] snp_data[90] snp_data[91] snp_data[92] snp_data[93] snp_data[118] snp_data[121] snp_data[125] snp_data[150] snp_data[154] snp_data[155] snp_data[173] snp_data[182] snp_data[185] snp_data[186] snp_data[214] snp_data[218] snp_data[219] snp_data[237] snp_data[249]}
  1892.0 {snp_data[9] snp_data[41] snp_data[62] snp_data[73] snp_data[156] snp_data[158] snp_data[220] snp_data[233]}
  1893.4 {snp_data[59] snp_data[95] snp_data[122] snp_data[123] snp_data[159] snp_data[223] snp_data[250]}
  1895.1 {snp_data[277]}
  1901.8 {snp_data[129] snp_data[193]}
  1903.0 {snp_data[162]}
  1903.2 {snp_data[22] snp_data[34] snp_data[38] snp_data[39] snp_data[53] snp_data[55] snp_data[97] snp_data[98] snp_data[102] snp_data[105] snp_data[109] snp_data[117] snp_data[119] snp_data[149] snp_data[166] snp_data[167] snp_data[169] snp_data[174] snp_data[183] snp_data[187] snp_data[226]}
  1903.3 {snp_data[32] snp_data[45] snp_data[96] snp_data[160] snp_data[161]}
  1903.4 {snp_data[225] snp_data[230] snp_data[238] snp_data[247] snp_data[251]}
  1903.9 {snp_data[23] snp_data[87] snp_data[151] snp_data[215]}
  1904.2 {snp_data[21]}
  1904.8 {snp_data[224]}
  1907.3 {snp_data[136]}
  1908.5 {snp_data[188]}
  1908.7 {snp_data[252]}
  1912.9 {snp_data[68]}
  1913.1 {snp_data[4]}
  1913.7 {snp_data[259]}
  1921.0 {snp_data[3]}
  1922.8 {snp_data[85] snp_data[133] snp_data[197]}
  1936.4 {snp_data[131]}
  1939.1 {snp_data[44]}
  1946.0 {snp_data[157] snp_data[221]}
  1946.4 {snp_data[108] snp_data[126] snp_data[222] snp_data[254]}
  1947.2 {snp_data[24]}
  1952.2 {snp_data[11] snp_data[128] snp_data[130] snp_data[138] snp_data[139] snp_data[192] snp_data[194] snp_data[203] snp_data[265] snp_data[266] snp_data[298] snp_data[328] snp_data[329] snp_data[330] snp_data[362] snp_data[426] snp_data[427] snp_data[458] snp_data[490] snp_data[491]}
  1952.9 {snp_data[258]}
  1953.4 {snp_data[264] snp_data[456]}
  1954.9 {snp_data[278] snp_data[295] snp_data[358] snp_data[423]}
  1955.0 {snp_data[280] snp_data[290] snp_data[311] snp_data[375] snp_data[439] snp_data[481] snp_data[503]}
  1955.1 {snp_data[352] snp_data[416] snp_data[417] snp_data[480]}
  1955.2 {snp_data[288] snp_data[294] snp_data[354] snp_data[361] snp_data[365] snp_data[373] snp_data[405] snp_data[422] snp_data[430] snp_data[443] snp_data[486] snp_data[494] snp_data[507]}
  1955.3 {snp_data[301] snp_data[309] snp_data[353] snp_data[425]}
  1956.2 {snp_data[444] snp_data[508]}
  1959.1 {snp_data[392]}
  1960.6 {snp_data[447] snp_data[511]}
  1961.0 {snp_data[6] snp_data[134]}
  1968.7 {snp_data[94]}
  1969.3 {snp_data[64]}
  1995.7 {snp_data[14] snp_data[18] snp_data[20] snp_data[30] snp_data[31] snp_data[35] snp_data[40] snp_data[46] snp_data[50] snp_data[52] snp_data[75] snp_data[78] snp_data[82] snp_data[84] snp_data[99] snp_data[103] snp_data[104] snp_data[110] snp_data[114] snp_data[116] snp_data[142] snp_data[146] snp_data[148] snp_data[163] snp_data[168] snp_data[178] snp_data[180] snp_data[181] snp_data[189] snp_data[206] snp_data[210] snp_data[212] snp_data[213] snp_data[227] snp_data[231] snp_data[232] snp_data[242] snp_data[243] snp_data[244] snp_data[245] snp_data[246] snp_data[253] snp_data[268] snp_data[272] snp_data[297] snp_data[304] snp_data[305] snp_data[312] snp_data[318] snp_data[332] snp_data[336] snp_data[368] snp_data[369] snp_data[376] snp_data[400] snp_data[412] snp_data[432] snp_data[433] snp_data[440] snp_data[446] snp_data[464] snp_data[476] snp_data[489] snp_data[492] snp_data[496] snp_data[497] snp_data[504]}
  1998.5 {snp_data[316] snp_data[380] snp_data[383]}
  1999.1 {snp_data[451]}
  2001.2 {snp_data[56] snp_data[120] snp_data[184] snp_data[248] snp_data[287] snp_data[387] snp_data[502]}
  2006.3 {snp_data[15] snp_data[19] snp_data[25] snp_data[43] snp_data[47] snp_data[51] snp_data[79] snp_data[83] snp_data[88] snp_data[89] snp_data[111] snp_data[115] snp_data[143] snp_data[147] snp_data[152] snp_data[153] snp_data[172] snp_data[175] snp_data[179] snp_data[207] snp_data[211] snp_data[217] snp_data[239] snp_data[363] snp_data[472]}
  2006.5 {snp_data[16] snp_data[270] snp_data[274]}
  2006.7 {snp_data[17] snp_data[42] snp_data[48] snp_data[49] snp_data[74] snp_data[80] snp_data[81] snp_data[106] snp_data[112] snp_data[113] snp_data[144] snp_data[145] snp_data[170] snp_data[171] snp_data[176] snp_data[177] snp_data[208] snp_data[209] snp_data[234] snp_data[235] snp_data[240] snp_data[241] snp_data[291] snp_data[296] snp_data[302] snp_data[306] snp_data[308] snp_data[334] snp_data[338] snp_data[355] snp_data[359] snp_data[360] snp_data[366] snp_data[370] snp_data[372] snp_data[398] snp_data[402] snp_data[419] snp_data[424] snp_data[434] snp_data[436] snp_data[437] snp_data[462] snp_data[466] snp_data[469] snp_data[483] snp_data[487] snp_data[488] snp_data[498] snp_data[499] snp_data[500] snp_data[501]}
  2008.1 {snp_data[319]}
  2008.8 {snp_data[0] snp_data[13]}
  2009.0 {snp_data[77] snp_data[141] snp_data[205]}
  2009.2 {snp_data[10] snp_data[70] snp_data[198] snp_data[202] snp_data[394]}
  2025.7 {snp_data[388]}
  2026.1 {snp_data[66] snp_data[341] snp_data[389] snp_data[453]}
  2039.2 {snp_data[350] snp_data[382] snp_data[510]}
  2040.8 {snp_data[262] snp_data[326] snp_data[390] snp_data[454]}
  2044.4 {snp_data[300] snp_data[364] snp_data[478]}
  2091.9 {snp_data[414]}
  2094.4 {snp_data[314] snp_data[315] snp_data[351] snp_data[378] snp_data[379] snp_data[415] snp_data[442] snp_data[479] snp_data[506]}
  2094.8 {snp_data[283] snp_data[284] snp_data[285] snp_data[310] snp_data[313] snp_data[317] snp_data[346] snp_data[347] snp_data[348] snp_data[349] snp_data[374] snp_data[377] snp_data[381] snp_data[411] snp_data[413] snp_data[438] snp_data[441] snp_data[475] snp_data[477] snp_data[505]}
  2100.8 {snp_data[256] snp_data[269] snp_data[271] snp_data[275]}
  2101.0 {snp_data[107] snp_data[216] snp_data[281] snp_data[282] snp_data[299] snp_data[303] snp_data[307] snp_data[333] snp_data[335] snp_data[339] snp_data[342] snp_data[344] snp_data[345] snp_data[367] snp_data[371] snp_data[385] snp_data[397] snp_data[399] snp_data[403] snp_data[406] snp_data[408] snp_data[409] snp_data[410] snp_data[428] snp_data[429] snp_data[431] snp_data[435] snp_data[449] snp_data[461] snp_data[463] snp_data[467] snp_data[470] snp_data[473] snp_data[474] snp_data[493] snp_data[495]}
  2120.4 {snp_op_grant}
  2253.3 {snp_data[452]}
  2293.9 {snp_data[195]}
  2313.4 {snp_rsp_sent}
}

set unit_output_budgets(jl2_snoop) {
  110.1 {snp_op_kind}
  122.6 {snp_op_entry[0] snp_op_entry[2]}
  122.9 {snp_op_entry[1]}
  246.0 {snp_rsp_txn[6]}
  247.0 {snp_rsp_state[1]}
  247.1 {snp_rsp_data}
  247.6 {snp_rsp_dirty snp_rsp_state[2]}
  247.7 {snp_rsp_txn[7]}
  248.4 {snp_rsp_state[0]}
  289.2 {snp_dat_data[115] snp_dat_data[116] snp_dat_data[117] snp_dat_data[118] snp_dat_data[119] snp_dat_data[120] snp_dat_data[121] snp_dat_data[122] snp_dat_data[123] snp_dat_data[124] snp_dat_data[125] snp_dat_data[126] snp_dat_data[127] snp_dat_data[128] snp_dat_data[129] snp_dat_data[130] snp_dat_data[131] snp_dat_data[132] snp_dat_data[133] snp_dat_data[134] snp_dat_data[135] snp_dat_data[136] snp_dat_data[137] snp_dat_data[138] snp_dat_data[139] snp_dat_data[140] snp_dat_data[141] snp_dat_data[142] snp_dat_data[143] snp_dat_data[144] snp_dat_data[145] snp_dat_data[146] snp_dat_data[147] snp_dat_data[148] snp_dat_data[149] snp_dat_data[150] snp_dat_data[151] snp_dat_data[152] snp_dat_data[153] snp_dat_data[154] snp_dat_data[155] snp_dat_data[156] snp_dat_data[157] snp_dat_data[158] snp_dat_data[159] snp_dat_data[160] snp_dat_data[161] snp_dat_data[162] snp_dat_data[163] snp_dat_data[164] snp_dat_data[165] snp_dat_data[166] snp_dat_data[167] snp_dat_data[168] snp_dat_data[169] snp_dat_data[170] snp_dat_data[171] snp_dat_data[172] snp_dat_data[173] snp_dat_data[174] snp_dat_data[175] snp_dat_data[176] snp_dat_data[177] snp_dat_data[178] snp_dat_data[179] snp_dat_data[180] snp_dat_data[181] snp_dat_data[182] snp_dat_data[183] snp_dat_data[184] snp_dat_data[185] snp_dat_data[186] snp_dat_data[187] snp_dat_data[188] snp_dat_data[189] snp_dat_data[190] snp_dat_data[191] snp_dat_data[192] snp_dat_data[193] snp_dat_data[194] snp_dat_data[195] snp_dat_data[196] snp_dat_data[197] snp_dat_data[198] snp_dat_data[199] snp_dat_data[200] snp_dat_data[201] snp_dat_data[202] snp_dat_data[203] snp_dat_data[204] snp_dat_data[205] snp_dat_data[206] snp_dat_data[207] snp_dat_data[208] snp_dat_data[209] snp_dat_data[210] snp_dat_data[211] snp_dat_data[212] snp_dat_data[213] snp_dat_data[214] snp_dat_data[247] snp_dat_data[248] snp_dat_data[249] snp_dat_data[250] snp_dat_data[251] snp_dat_data[252] snp_dat_data[253] snp_dat_data[254]}
  289.5 {snp_dat_data[37] snp_dat_data[38] snp_dat_data[39] snp_dat_data[40] snp_dat_data[41] snp_dat_data[42] snp_dat_data[43] snp_dat_data[44] snp_dat_data[45] snp_dat_data[46] snp_dat_data[47] snp_dat_data[48] snp_dat_data[49] snp_dat_data[50] snp_dat_data[51] snp_dat_data[52] snp_dat_data[53] snp_dat_data[54] snp_dat_data[55] snp_dat_data[56] snp_dat_data[57] snp_dat_data[58] snp_dat_data[59] snp_dat_data[60] snp_dat_data[61] snp_dat_data[62] snp_dat_data[63] snp_dat_data[64] snp_dat_data[65] snp_dat_data[66] snp_dat_data[67] snp_dat_data[68] snp_dat_data[69] snp_dat_data[70] snp_dat_data[71] snp_dat_data[72] snp_dat_data[73] snp_dat_data[74] snp_dat_data[75] snp_dat_data[76] snp_dat_data[77] snp_dat_data[78] snp_dat_data[79] snp_dat_data[80] snp_dat_data[81] snp_dat_data[82] snp_dat_data[83] snp_dat_data[84] snp_dat_data[85] snp_dat_data[86] snp_dat_data[87] snp_dat_data[88] snp_dat_data[89] snp_dat_data[90] snp_dat_data[91] snp_dat_data[92] snp_dat_data[93] snp_dat_data[94] snp_dat_data[95] snp_dat_data[96] snp_dat_data[97] snp_dat_data[98] snp_dat_data[99] snp_dat_data[100] snp_dat_data[101] snp_dat_data[102] snp_dat_data[103] snp_dat_data[104] snp_dat_data[105] snp_dat_data[106] snp_dat_data[107] snp_dat_data[108] snp_dat_data[109] snp_dat_data[110] snp_dat_data[111] snp_dat_data[112] snp_dat_data[113] snp_dat_data[114] snp_dat_data[215] snp_dat_data[216] snp_dat_data[217] snp_dat_data[218] snp_dat_data[219] snp_dat_data[220] snp_dat_data[221] snp_dat_data[222] snp_dat_data[223] snp_dat_data[224] snp_dat_data[225] snp_dat_data[226] snp_dat_data[227] snp_dat_data[228] snp_dat_data[229] snp_dat_data[230] snp_dat_data[231] snp_dat_data[232] snp_dat_data[233] snp_dat_data[234] snp_dat_data[235] snp_dat_data[236]}
  289.8 {snp_dat_data[237] snp_dat_data[238] snp_dat_data[239] snp_dat_data[240] snp_dat_data[241] snp_dat_data[242] snp_dat_data[243] snp_dat_data[244] snp_dat_data[245] snp_dat_data[246]}
  294.5 {tag_snp_rd_set[0] tag_snp_rd_set[1] tag_snp_rd_set[2] tag_snp_rd_set[4] tag_snp_rd_set[5] tag_snp_rd_set[6]}
  307.9 {tag_snp_rd_set[3]}
  312.2 {snp_dat_data[15] snp_dat_data[16] snp_dat_data[17] snp_dat_data[18] snp_dat_data[19] snp_dat_data[20] snp_dat_data[21] snp_dat_data[22] snp_dat_data[23] snp_dat_data[24] snp_dat_data[25] snp_dat_data[26] snp_dat_data[27] snp_dat_data[28] snp_dat_data[29] snp_dat_data[30] snp_dat_data[31] snp_dat_data[32] snp_dat_data[33] snp_dat_data[34] snp_dat_data[35] snp_dat_data[36]}
  312.6 {snp_dat_data[7] snp_dat_data[8] snp_dat_data[9] snp_dat_data[10] snp_dat_data[11] snp_dat_data[12] snp_dat_data[13] snp_dat_data[14]}
  312.9 {snp_dat_data[0] snp_dat_data[1] snp_dat_data[2] snp_dat_data[3] snp_dat_data[4] snp_dat_data[5] snp_dat_data[6] snp_dat_data[255]}
  320.3 {tag_snp_rd_en}
  349.9 {snp_rsp_line[1] snp_rsp_line[2] snp_rsp_line[3] snp_rsp_line[9] snp_rsp_line[11] snp_rsp_line[16] snp_rsp_line[17] snp_rsp_line[19] snp_rsp_line[25] snp_rsp_line[33] snp_rsp_line[34] snp_rsp_line[35] snp_rsp_txn[3] snp_rsp_txn[5]}
  350.0 {snp_rsp_line[21] snp_rsp_line[24] snp_rsp_line[27] snp_rsp_line[38] snp_rsp_line[39] snp_rsp_line[40] snp_rsp_txn[2]}
  350.7 {snp_rsp_line[6] snp_rsp_line[8] snp_rsp_line[14] snp_rsp_line[29]}
  350.8 {snp_rsp_line[0] snp_rsp_line[5] snp_rsp_line[15] snp_rsp_line[18] snp_rsp_line[20] snp_rsp_line[23] snp_rsp_line[30] snp_rsp_line[31] snp_rsp_line[32] snp_rsp_line[37] snp_rsp_line[41] snp_rsp_txn[0] snp_rsp_txn[4]}
  350.9 {snp_rsp_line[28] snp_rsp_line[36]}
  351.1 {snp_rsp_line[26] snp_rsp_txn[1]}
  351.4 {snp_rsp_line[4] snp_rsp_line[22]}
  352.2 {snp_rsp_line[7] snp_rsp_line[10] snp_rsp_line[12]}
  353.2 {snp_rsp_line[13]}
  387.0 {snp_dat_line[35] snp_dat_line[37]}
  387.2 {snp_dat_line[3] snp_dat_line[10] snp_dat_line[28] snp_dat_line[30] snp_dat_line[33] snp_dat_txn[4]}
  387.3 {snp_dat_line[7] snp_dat_line[8] snp_dat_line[16] snp_dat_line[17] snp_dat_line[22] snp_dat_line[36] snp_dat_line[38] snp_dat_line[40]}
  387.5 {snp_dat_line[39] snp_dat_txn[0] snp_dat_txn[1] snp_dat_txn[2] snp_dat_txn[3]}
  388.2 {snp_dat_line[0] snp_dat_line[9] snp_dat_line[12] snp_dat_line[13] snp_dat_line[14] snp_dat_line[15] snp_dat_line[26] snp_dat_line[27] snp_dat_line[29] snp_dat_line[31] snp_dat_line[32]}
  388.3 {snp_dat_line[1] snp_dat_line[2] snp_dat_line[5] snp_dat_line[11] snp_dat_line[18] snp_dat_line[19] snp_dat_line[20] snp_dat_line[21] snp_dat_line[23] snp_dat_line[24] snp_dat_line[25] snp_dat_line[34]}
  388.6 {snp_dat_line[41] snp_dat_txn[5]}
  400.4 {snp_op_line[23]}
  401.1 {snp_dat_line[4] snp_dat_line[6]}
  417.1 {snp_dat_txn[6]}
  417.8 {snp_dat_txn[7]}
  435.2 {snp_op_line[36]}
  436.0 {snp_op_line[3]}
  461.0 {snp_op_line[27] snp_op_line[32] snp_op_line[38]}
  461.9 {snp_op_line[35]}
  462.1 {snp_op_line[8] snp_op_line[10] snp_op_line[14] snp_op_line[22] snp_op_line[24] snp_op_line[29] snp_op_line[30]}
  462.3 {snp_op_line[13] snp_op_line[17]}
  462.7 {snp_op_line[34]}
  463.8 {snp_op_line[28]}
  464.5 {snp_op_line[5] snp_op_line[11] snp_op_line[12] snp_op_line[20] snp_op_line[26] snp_op_line[37]}
  464.6 {snp_op_line[16] snp_op_line[18]}
  464.7 {snp_op_line[6] snp_op_line[9]}
  465.5 {snp_op_line[31] snp_op_line[33]}
  465.7 {snp_op_line[41]}
  466.7 {snp_op_line[15]}
  467.1 {snp_op_line[1]}
  481.6 {snp_op_line[7] snp_op_line[39] snp_op_line[40]}
  481.8 {snp_op_line[19]}
  483.2 {snp_op_line[2] snp_op_line[4]}
  483.9 {snp_op_line[21] snp_op_line[25]}
  484.1 {snp_op_line[0]}
  520.9 {snp_dat_beat}
  807.1 {iq_push_valid}
  1217.8 {vb_snp_valid}
  1532.9 {vb_snp_idx[2]}
  1543.4 {vb_snp_idx[1]}
  1693.0 {vb_snp_idx[0]}
  1829.5 {snp_busy_count[2]}
  1845.6 {snp_op_valid}
  1860.9 {snp_busy_count[1]}
  1873.0 {snp_rsp_valid}
  1929.0 {snp_busy_count[0]}
  1981.6 {snp_dat_valid}
  2039.8 {snp_crd_return[0]}
  2040.7 {snp_busy_count[3]}
  2051.6 {snp_crd_return[1]}
  2182.4 {vb_snp_op}
  2548.1 {iq_push_line[26]}
  2548.8 {iq_push_line[18]}
  2550.5 {iq_push_line[6]}
  2550.6 {iq_push_line[37]}
  2551.6 {iq_push_line[28]}
  2554.6 {iq_push_line[30]}
  2555.3 {iq_push_line[5]}
  2556.8 {iq_push_line[34]}
  2557.0 {iq_push_line[23]}
  2557.2 {iq_push_line[14]}
  2558.3 {iq_push_line[10] iq_push_line[19] iq_push_line[36]}
  2558.5 {iq_push_line[39]}
  2558.6 {iq_push_line[11]}
  2558.9 {iq_push_line[25] iq_push_line[38]}
  2559.1 {iq_push_line[2] iq_push_line[12]}
  2559.2 {iq_push_line[0] iq_push_line[35]}
  2559.3 {iq_push_line[20]}
  2560.1 {iq_push_line[9] iq_push_line[15]}
  2560.4 {iq_push_line[3] iq_push_line[13] iq_push_line[24] iq_push_line[29]}
  2560.5 {iq_push_line[17] iq_push_line[31]}
  2560.6 {iq_push_line[8]}
  2560.9 {iq_push_line[21]}
  2561.3 {iq_push_line[32]}
  2561.4 {iq_push_line[4] iq_push_line[22]}
  2561.6 {iq_push_line[40]}
  2562.1 {iq_push_line[27]}
  2562.4 {iq_push_line[1] iq_push_line[16] iq_push_line[33] iq_push_line[41]}
  2562.8 {iq_push_line[7]}
}

set unit_input_budgets(jl2_inv_queue) {
  215.2 {iq_push_line[7]}
  215.6 {iq_push_line[1] iq_push_line[16] iq_push_line[33] iq_push_line[41]}
  215.9 {iq_push_line[27]}
  216.4 {iq_push_line[40]}
  216.6 {iq_push_line[4] iq_push_line[22]}
  216.7 {iq_push_line[32]}
  217.1 {iq_push_line[21]}
  217.4 {iq_push_line[8]}
  217.5 {iq_push_line[17] iq_push_line[31]}
  217.6 {iq_push_line[3] iq_push_line[13] iq_push_line[24] iq_push_line[29]}
  217.9 {iq_push_line[9] iq_push_line[15]}
  218.7 {iq_push_line[20]}
  218.8 {iq_push_line[0] iq_push_line[35]}
  218.9 {iq_push_line[2] iq_push_line[12]}
  219.1 {iq_push_line[25] iq_push_line[38]}
  219.4 {iq_push_line[11]}
  219.5 {iq_push_line[39]}
  219.7 {iq_push_line[10] iq_push_line[19] iq_push_line[36]}
  220.8 {iq_push_line[14]}
  221.0 {iq_push_line[23]}
  221.2 {iq_push_line[34]}
  222.7 {iq_push_line[5]}
  223.4 {iq_push_line[30]}
  226.4 {iq_push_line[28]}
  227.4 {iq_push_line[37]}
  227.5 {iq_push_line[6]}
  229.2 {iq_push_line[18]}
  229.9 {iq_push_line[26]}
  337.1 {iq_mark}
  339.7 {msg_wait}
  481.8 {fence_wait}
  610.0 {iq_drop_line[6]}
  793.5 {iq_apply_done_idx[2]}
  796.4 {iq_apply_done_idx[0]}
  803.9 {iq_apply_done_idx[1]}
  1424.5 {iq_drop_line[41]}
  1484.1 {iq_drop_line[26]}
  1484.8 {iq_drop_line[27]}
  1485.6 {iq_drop_line[18]}
  1494.1 {iq_drop_line[7]}
  1494.8 {iq_drop_line[21]}
  1497.2 {iq_drop_line[24]}
  1499.1 {iq_drop_line[8]}
  1499.7 {iq_drop_line[25]}
  1503.1 {iq_drop_line[19]}
  1504.8 {iq_drop_line[17]}
  1507.9 {iq_drop_line[4]}
  1521.1 {iq_drop_line[11]}
  1522.9 {iq_drop_line[15]}
  1526.4 {iq_drop_line[30]}
  1532.4 {iq_drop_line[2]}
  1538.3 {iq_drop_line[38]}
  1540.4 {iq_drop_line[35]}
  1543.9 {iq_drop_line[33]}
  1549.7 {iq_drop_line[22]}
  1550.4 {iq_drop_line[9]}
  1552.0 {iq_drop_line[16]}
  1555.5 {iq_drop_line[10]}
  1557.0 {iq_drop_line[14]}
  1561.1 {iq_drop_line[23]}
  1564.9 {iq_drop_line[37]}
  1566.5 {iq_drop_line[12]}
  1573.2 {iq_drop_line[34]}
  1579.8 {iq_apply_done_valid}
  1580.3 {iq_drop_line[29]}
  1599.2 {iq_drop_line[39]}
  1599.3 {iq_drop_line[13] iq_drop_line[40]}
  1601.0 {iq_drop_line[3]}
  1603.1 {iq_drop_line[32]}
  1608.5 {iq_drop_line[0]}
  1611.2 {iq_drop_line[1]}
  1643.7 {iq_drop_valid}
  1656.4 {iq_drop_line[31]}
  1672.4 {iq_drop_line[36]}
  1673.9 {iq_drop_line[5]}
  1679.9 {iq_drop_line[28]}
  1741.1 {iq_drop_line[20]}
  1970.9 {iq_push_valid}
  2503.4 {iq_apply_grant}
}

set unit_output_budgets(jl2_inv_queue) {
  110.1 {iq_apply_idx[0] iq_apply_idx[2]}
  475.8 {iq_apply_line[36]}
  478.1 {iq_apply_line[3]}
  582.3 {iq_apply_line[23]}
  603.0 {iq_apply_line[19] iq_apply_line[39]}
  629.9 {iq_apply_line[40]}
  633.5 {iq_apply_line[7]}
  633.6 {iq_apply_line[21] iq_apply_line[25]}
  638.8 {iq_apply_line[4]}
  642.3 {iq_apply_line[2]}
  646.3 {iq_apply_line[0]}
  721.0 {iq_apply_line[16] iq_apply_line[18] iq_apply_line[22] iq_apply_line[24] iq_apply_line[28] iq_apply_line[33]}
  751.9 {iq_apply_line[35] iq_apply_line[37]}
  754.8 {iq_apply_line[32] iq_apply_line[34]}
  756.0 {iq_apply_line[10] iq_apply_line[13] iq_apply_line[15]}
  756.3 {iq_apply_line[5] iq_apply_line[8]}
  756.4 {iq_apply_line[9] iq_apply_line[17] iq_apply_line[20] iq_apply_line[29]}
  757.8 {iq_apply_line[11] iq_apply_line[12] iq_apply_line[27]}
  759.6 {iq_apply_line[30]}
  760.2 {iq_apply_line[31]}
  761.6 {iq_apply_line[14] iq_apply_line[26] iq_apply_line[38]}
  761.9 {iq_apply_line[6]}
  772.1 {iq_apply_line[1] iq_apply_line[41]}
  1441.2 {iq_full}
  1477.4 {iq_apply_urgent}
  1496.5 {iq_apply_valid}
  1684.0 {iq_apply_idx[1]}
  1939.5 {count[2]}
  1980.0 {iq_marked_pending}
  2008.4 {count[1]}
  2009.6 {count[3]}
  2089.9 {count[0]}
  2514.9 {iq_line_flat[335]}
  2515.0 {iq_line_flat[258]}
  2515.8 {iq_line_flat[314]}
  2516.4 {iq_line_flat[173]}
  2516.6 {iq_line_flat[152]}
  2516.8 {iq_line_flat[183]}
  2517.0 {iq_line_flat[312]}
  2517.9 {iq_line_flat[162]}
  2518.2 {iq_line_flat[38]}
  2518.3 {iq_line_flat[144]}
  2518.4 {iq_line_flat[321]}
  2518.5 {iq_line_flat[163]}
  2519.0 {iq_line_flat[34]}
  2519.2 {iq_line_flat[200]}
  2519.8 {iq_line_flat[184] iq_line_flat[189]}
  2520.1 {iq_line_flat[205]}
  2520.2 {iq_line_flat[315]}
  2520.4 {iq_line_flat[298]}
  2520.6 {iq_line_flat[334]}
  2520.7 {iq_line_flat[195] iq_line_flat[203]}
  2520.8 {iq_line_flat[329]}
  2521.0 {iq_line_flat[14] iq_line_flat[311]}
  2521.1 {iq_line_flat[29] iq_line_flat[229] iq_line_flat[233]}
  2521.2 {iq_line_flat[12] iq_line_flat[185] iq_line_flat[316]}
  2521.3 {iq_line_flat[166] iq_line_flat[232]}
  2521.4 {iq_line_flat[302]}
  2521.7 {iq_line_flat[206] iq_line_flat[250]}
  2521.8 {iq_line_flat[164] iq_line_flat[209]}
  2522.1 {iq_line_flat[181] iq_line_flat[322] iq_line_flat[327]}
  2522.3 {iq_line_flat[6] iq_line_flat[35] iq_line_flat[220]}
  2522.4 {iq_line_flat[194] iq_line_flat[245] iq_line_flat[294] iq_line_flat[304]}
  2522.6 {iq_line_flat[224] iq_line_flat[309]}
  2522.7 {iq_line_flat[26]}
  2522.8 {iq_line_flat[105] iq_line_flat[106]}
  2522.9 {iq_line_flat[8] iq_line_flat[300]}
  2523.0 {iq_line_flat[328]}
  2523.1 {iq_line_flat[140] iq_line_flat[179] iq_line_flat[296]}
  2523.2 {iq_line_flat[270] iq_line_flat[288]}
  2523.3 {iq_line_flat[262]}
  2523.5 {iq_line_flat[168] iq_line_flat[187] iq_line_flat[198]}
  2523.7 {iq_line_flat[150]}
  2523.8 {iq_line_flat[137] iq_line_flat[201]}
  2523.9 {iq_line_flat[100] iq_line_flat[197]}
  2524.1 {iq_line_flat[180]}
  2524.2 {iq_line_flat[123] iq_line_flat[128]}
  2524.3 {iq_line_flat[172]}
  2524.4 {iq_line_flat[61] iq_line_flat[136]}
  2524.5 {iq_line_flat[104] iq_line_flat[190]}
  2524.7 {iq_line_flat[138] iq_line_flat[146] iq_line_flat[182] iq_line_flat[307]}
  2524.8 {iq_line_flat[174]}
  2524.9 {iq_line_flat[110] iq_line_flat[243]}
  2525.0 {iq_line_flat[11] iq_line_flat[169]}
  2525.1 {iq_line_flat[141] iq_line_flat[155] iq_line_flat[237]}
  2525.2 {iq_line_flat[45] iq_line_flat[57] iq_line_flat[63] iq_line_flat[90] iq_line_flat[208] iq_line_flat[305]}
  2525.4 {iq_line_flat[16] iq_line_flat[142] iq_line_flat[170] iq_line_flat[326]}
  2525.5 {iq_line_flat[148]}
  2525.6 {iq_line_flat[58]}
  2525.7 {iq_line_flat[129]}
  2525.8 {iq_line_flat[323]}
  2525.9 {iq_line_flat[268] iq_line_flat[320] iq_line_flat[332]}
  2526.0 {iq_line_flat[51] iq_line_flat[297] iq_line_flat[308] iq_line_flat[324]}
  2526.1 {iq_line_flat[59] iq_line_flat[139] iq_line_flat[158] iq_line_flat[310] iq_line_flat[330]}
  2526.2 {iq_line_flat[126] iq_line_flat[202] iq_line_flat[239] iq_line_flat[303] iq_line_flat[317] iq_line_flat[318] iq_line_flat[331]}
  2526.3 {iq_line_flat[10] iq_line_flat[21] iq_line_flat[199] iq_line_flat[212]}
  2526.4 {iq_line_flat[18] iq_line_flat[24] iq_line_flat[186] iq_line_flat[251] iq_line_flat[295] iq_line_flat[313]}
  2526.5 {iq_line_flat[9] iq_line_flat[135] iq_line_flat[145] iq_line_flat[156] iq_line_flat[275] iq_line_flat[306]}
  2526.6 {iq_line_flat[30] iq_line_flat[204] iq_line_flat[301]}
  2526.7 {iq_line_flat[196] iq_line_flat[319] iq_line_flat[325] iq_line_flat[333]}
  2526.8 {iq_line_flat[112] iq_line_flat[120]}
  2526.9 {iq_line_flat[64] iq_line_flat[147] iq_line_flat[161] iq_line_flat[210] iq_line_flat[293]}
  2527.0 {iq_line_flat[39] iq_line_flat[70] iq_line_flat[281]}
  2527.1 {iq_line_flat[1] iq_line_flat[42] iq_line_flat[80]}
  2527.2 {iq_line_flat[76] iq_line_flat[101] iq_line_flat[211] iq_line_flat[219] iq_line_flat[241]}
  2527.3 {iq_line_flat[3] iq_line_flat[19] iq_line_flat[33] iq_line_flat[41] iq_line_flat[47] iq_line_flat[89] iq_line_flat[117] iq_line_flat[131] iq_line_flat[157] iq_line_flat[283]}
  2527.4 {iq_line_flat[167]}
  2527.5 {iq_line_flat[48] iq_line_flat[55] iq_line_flat[221] iq_line_flat[299]}
  2527.6 {iq_line_flat[62] iq_line_flat[118] iq_line_flat[171] iq_line_flat[192]}
  2527.7 {iq_line_flat[4] iq_line_flat[27] iq_line_flat[87] iq_line_flat[94] iq_line_flat[151] iq_line_flat[188] iq_line_flat[252]}
  2527.8 {iq_line_flat[50] iq_line_flat[115] iq_line_flat[127] iq_line_flat[257]}
  2527.9 {iq_line_flat[37] iq_line_flat[40] iq_line_flat[77] iq_line_flat[154] iq_line_flat[178] iq_line_flat[213]}
  2528.0 {iq_line_flat[43] iq_line_flat[72] iq_line_flat[88] iq_line_flat[177]}
  2528.1 {iq_line_flat[28] iq_line_flat[31] iq_line_flat[96] iq_line_flat[97] iq_line_flat[207]}
  2528.2 {iq_line_flat[44] iq_line_flat[56] iq_line_flat[60] iq_line_flat[91] iq_line_flat[125] iq_line_flat[175] iq_line_flat[263] iq_line_flat[267]}
  2528.3 {iq_line_flat[130] iq_line_flat[159] iq_line_flat[176] iq_line_flat[227]}
  2528.4 {iq_line_flat[52] iq_line_flat[193] iq_line_flat[280]}
  2528.5 {iq_line_flat[49]}
  2528.6 {iq_line_flat[54] iq_line_flat[109] iq_line_flat[122] iq_line_flat[149] iq_line_flat[246]}
  2528.7 {iq_line_flat[153] iq_line_flat[191]}
  2528.8 {iq_line_flat[23] iq_line_flat[132] iq_line_flat[143] iq_line_flat[272] iq_line_flat[274]}
  2528.9 {iq_line_flat[261] iq_line_flat[266]}
  2529.0 {iq_line_flat[253] iq_line_flat[277] iq_line_flat[290]}
  2529.1 {iq_line_flat[79] iq_line_flat[133] iq_line_flat[165] iq_line_flat[291]}
  2529.3 {iq_line_flat[119] iq_line_flat[231] iq_line_flat[255]}
  2529.4 {iq_line_flat[75] iq_line_flat[95] iq_line_flat[103] iq_line_flat[284] iq_line_flat[292]}
  2529.5 {iq_line_flat[71] iq_line_flat[134] iq_line_flat[278]}
  2529.6 {iq_line_flat[65] iq_line_flat[86] iq_line_flat[98]}
  2529.7 {iq_line_flat[160] iq_line_flat[282]}
  2529.8 {iq_line_flat[83]}
  2529.9 {iq_line_flat[230] iq_line_flat[242] iq_line_flat[276]}
  2530.2 {iq_line_flat[238]}
  2530.3 {iq_line_flat[92]}
  2530.4 {iq_line_flat[20] iq_line_flat[66] iq_line_flat[102]}
  2530.6 {iq_line_flat[114] iq_line_flat[226]}
  2530.7 {iq_line_flat[111]}
  2530.8 {iq_line_flat[13] iq_line_flat[22] iq_line_flat[67] iq_line_flat[216]}
  2531.0 {iq_line_flat[17]}
  2531.1 {iq_line_flat[15]}
  2531.2 {iq_line_flat[53] iq_line_flat[68]}
  2531.3 {iq_line_flat[0] iq_line_flat[25]}
  2531.4 {iq_line_flat[74]}
  2531.6 {iq_line_flat[81] iq_line_flat[93] iq_line_flat[99] iq_line_flat[247] iq_line_flat[256] iq_line_flat[286]}
  2531.7 {iq_line_flat[32] iq_line_flat[84] iq_line_flat[85] iq_line_flat[107] iq_line_flat[113]}
  2531.9 {iq_line_flat[36] iq_line_flat[121] iq_line_flat[124]}
  2532.0 {iq_line_flat[7] iq_line_flat[116]}
  2532.1 {iq_line_flat[5] iq_line_flat[269]}
  2532.2 {iq_line_flat[46] iq_line_flat[69]}
  2532.3 {iq_line_flat[214] iq_line_flat[279]}
  2532.4 {iq_line_flat[78]}
  2532.5 {iq_line_flat[108]}
  2532.6 {iq_line_flat[82]}
  2532.7 {iq_line_flat[273]}
  2533.0 {iq_line_flat[264]}
  2533.2 {iq_line_flat[289]}
  2533.4 {iq_line_flat[259] iq_line_flat[285]}
  2533.5 {iq_line_flat[260] iq_line_flat[265]}
  2533.6 {iq_line_flat[2]}
  2533.7 {iq_line_flat[271]}
  2533.8 {iq_line_flat[254] iq_line_flat[287]}
  2539.0 {iq_valid_vec[3]}
  2543.1 {iq_valid_vec[7]}
  2544.6 {iq_valid_vec[4]}
  2546.0 {iq_line_flat[249]}
  2548.0 {iq_valid_vec[0]}
  2548.2 {iq_valid_vec[5]}
  2549.0 {iq_line_flat[228]}
  2550.0 {iq_valid_vec[2]}
  2550.5 {iq_valid_vec[1]}
  2552.3 {iq_line_flat[225]}
  2553.1 {iq_line_flat[234]}
  2553.3 {iq_line_flat[215]}
  2553.5 {iq_line_flat[222]}
  2553.6 {iq_line_flat[235]}
  2553.8 {iq_line_flat[218]}
  2553.9 {iq_line_flat[217]}
  2554.0 {iq_line_flat[244]}
  2554.3 {iq_valid_vec[6]}
  2554.4 {iq_line_flat[73]}
  2554.5 {iq_line_flat[248]}
  2554.8 {iq_line_flat[223] iq_line_flat[240]}
  2555.1 {iq_line_flat[236]}
}

set unit_input_budgets(jl2_fabric_if) {
  222.9 {iq_line_flat[236]}
  223.2 {iq_line_flat[223] iq_line_flat[240]}
  223.5 {iq_line_flat[248]}
  223.6 {iq_line_flat[73]}
  223.7 {iq_valid_vec[6]}
  224.0 {iq_line_flat[244]}
  224.1 {iq_line_flat[217]}
  224.2 {iq_line_flat[218]}
  224.4 {iq_line_flat[235]}
  224.5 {iq_line_flat[222]}
  224.7 {iq_line_flat[215]}
  224.9 {iq_line_flat[234]}
  225.7 {iq_line_flat[225]}
  227.5 {iq_valid_vec[1]}
  228.0 {iq_valid_vec[2]}
  229.0 {iq_line_flat[228]}
  229.8 {iq_valid_vec[5]}
  230.0 {iq_valid_vec[0]}
  232.0 {iq_line_flat[249]}
  233.4 {iq_valid_vec[4]}
  234.9 {iq_valid_vec[7]}
  239.0 {iq_valid_vec[3]}
  244.2 {iq_line_flat[254] iq_line_flat[287]}
  244.3 {iq_line_flat[271]}
  244.4 {iq_line_flat[2]}
  244.5 {iq_line_flat[260] iq_line_flat[265]}
  244.6 {iq_line_flat[259] iq_line_flat[285]}
  244.8 {iq_line_flat[289]}
  245.0 {iq_line_flat[264]}
  245.3 {iq_line_flat[273]}
  245.4 {iq_line_flat[82]}
  245.5 {iq_line_flat[108]}
  245.6 {iq_line_flat[78]}
  245.7 {iq_line_flat[214] iq_line_flat[279]}
  245.8 {iq_line_flat[46] iq_line_flat[69]}
  245.9 {iq_line_flat[5] iq_line_flat[269]}
  246.0 {iq_line_flat[7] iq_line_flat[116]}
  246.1 {iq_line_flat[36] iq_line_flat[121] iq_line_flat[124]}
  246.3 {iq_line_flat[32] iq_line_flat[84] iq_line_flat[85] iq_line_flat[107] iq_line_flat[113]}
  246.4 {iq_line_flat[81] iq_line_flat[93] iq_line_flat[99] iq_line_flat[247] iq_line_flat[256] iq_line_flat[286]}
  246.6 {iq_line_flat[74]}
  246.7 {iq_line_flat[0] iq_line_flat[25]}
  246.8 {iq_line_flat[53] iq_line_flat[68]}
  246.9 {iq_line_flat[15]}
  247.0 {iq_line_flat[17]}
  247.2 {iq_line_flat[13] iq_line_flat[22] iq_line_flat[67] iq_line_flat[216]}
  247.3 {iq_line_flat[111]}
  247.4 {iq_line_flat[114] iq_line_flat[226]}
  247.6 {iq_line_flat[20] iq_line_flat[66] iq_line_flat[102]}
  247.7 {iq_line_flat[92]}
  247.8 {iq_line_flat[238]}
  248.1 {iq_line_flat[230] iq_line_flat[242] iq_line_flat[276]}
  248.2 {iq_line_flat[83]}
  248.3 {iq_line_flat[160] iq_line_flat[282]}
  248.4 {iq_line_flat[65] iq_line_flat[86] iq_line_flat[98]}
  248.5 {iq_line_flat[71] iq_line_flat[134] iq_line_flat[278]}
  248.6 {iq_line_flat[75] iq_line_flat[95] iq_line_flat[103] iq_line_flat[284] iq_line_flat[292]}
  248.7 {iq_line_flat[119] iq_line_flat[231] iq_line_flat[255]}
  248.9 {iq_line_flat[79] iq_line_flat[133] iq_line_flat[165] iq_line_flat[291]}
  249.0 {iq_line_flat[253] iq_line_flat[277] iq_line_flat[290]}
  249.1 {iq_line_flat[261] iq_line_flat[266]}
  249.2 {iq_line_flat[23] iq_line_flat[132] iq_line_flat[143] iq_line_flat[272] iq_line_flat[274]}
  249.3 {init_done iq_line_flat[153] iq_line_flat[191]}
  249.4 {iq_line_flat[54] iq_line_flat[109] iq_line_flat[122] iq_line_flat[149] iq_line_flat[246]}
  249.5 {iq_line_flat[49]}
  249.6 {iq_line_flat[52] iq_line_flat[193] iq_line_flat[280]}
  249.7 {iq_line_flat[130] iq_line_flat[159] iq_line_flat[176] iq_line_flat[227]}
  249.8 {iq_line_flat[44] iq_line_flat[56] iq_line_flat[60] iq_line_flat[91] iq_line_flat[125] iq_line_flat[175] iq_line_flat[263] iq_line_flat[267]}
  249.9 {iq_line_flat[28] iq_line_flat[31] iq_line_flat[96] iq_line_flat[97] iq_line_flat[207]}
  250.0 {iq_line_flat[43] iq_line_flat[72] iq_line_flat[88] iq_line_flat[177]}
  250.1 {iq_line_flat[37] iq_line_flat[40] iq_line_flat[77] iq_line_flat[154] iq_line_flat[178] iq_line_flat[213]}
  250.2 {iq_line_flat[50] iq_line_flat[115] iq_line_flat[127] iq_line_flat[257]}
  250.3 {iq_line_flat[4] iq_line_flat[27] iq_line_flat[87] iq_line_flat[94] iq_line_flat[151] iq_line_flat[188] iq_line_flat[252]}
  250.4 {iq_line_flat[62] iq_line_flat[118] iq_line_flat[171] iq_line_flat[192]}
  250.5 {iq_line_flat[48] iq_line_flat[55] iq_line_flat[221] iq_line_flat[299]}
  250.6 {iq_line_flat[167]}
  250.7 {iq_line_flat[3] iq_line_flat[19] iq_line_flat[33] iq_line_flat[41] iq_line_flat[47] iq_line_flat[89] iq_line_flat[117] iq_line_flat[131] iq_line_flat[157] iq_line_flat[283]}
  250.8 {iq_line_flat[76] iq_line_flat[101] iq_line_flat[211] iq_line_flat[219] iq_line_flat[241]}
  250.9 {iq_line_flat[1] iq_line_flat[42] iq_line_flat[80]}
  251.0 {iq_line_flat[39] iq_line_flat[70] iq_line_flat[281]}
  251.1 {iq_line_flat[64] iq_line_flat[147] iq_line_flat[161] iq_line_flat[210] iq_line_flat[293]}
  251.2 {iq_line_flat[112] iq_line_flat[120]}
  251.3 {iq_line_flat[196] iq_line_flat[319] iq_line_flat[325] iq_line_flat[333]}
  251.4 {iq_line_flat[30] iq_line_flat[204] iq_line_flat[301]}
  251.5 {iq_line_flat[9] iq_line_flat[135] iq_line_flat[145] iq_line_flat[156] iq_line_flat[275] iq_line_flat[306]}
  251.6 {iq_line_flat[18] iq_line_flat[24] iq_line_flat[186] iq_line_flat[251] iq_line_flat[295] iq_line_flat[313]}
  251.7 {iq_line_flat[10] iq_line_flat[21] iq_line_flat[199] iq_line_flat[212]}
  251.8 {iq_line_flat[126] iq_line_flat[202] iq_line_flat[239] iq_line_flat[303] iq_line_flat[317] iq_line_flat[318] iq_line_flat[331]}
  251.9 {iq_line_flat[59] iq_line_flat[139] iq_line_flat[158] iq_line_flat[310] iq_line_flat[330]}
  252.0 {iq_line_flat[51] iq_line_flat[297] iq_line_flat[308] iq_line_flat[324]}
  252.1 {iq_line_flat[268] iq_line_flat[320] iq_line_flat[332]}
  252.2 {iq_line_flat[323]}
  252.3 {iq_line_flat[129]}
  252.4 {iq_line_flat[58]}
  252.5 {iq_line_flat[148]}
  252.6 {iq_line_flat[16] iq_line_flat[142] iq_line_flat[170] iq_line_flat[326]}
  252.8 {iq_line_flat[45] iq_line_flat[57] iq_line_flat[63] iq_line_flat[90] iq_line_flat[208] iq_line_flat[305]}
  252.9 {iq_line_flat[141] iq_line_flat[155] iq_line_flat[237]}
  253.0 {iq_line_flat[11] iq_line_flat[169]}
  253.1 {iq_line_flat[110] iq_line_flat[243]}
  253.2 {iq_line_flat[174]}
  253.3 {iq_line_flat[138] iq_line_flat[146] iq_line_flat[182] iq_line_flat[307]}
  253.5 {iq_line_flat[104] iq_line_flat[190]}
  253.6 {iq_line_flat[61] iq_line_flat[136]}
  253.7 {iq_line_flat[172]}
  253.8 {iq_line_flat[123] iq_line_flat[128]}
  253.9 {iq_line_flat[180]}
  254.1 {iq_line_flat[100] iq_line_flat[197]}
  254.2 {iq_line_flat[137] iq_line_flat[201]}
  254.3 {iq_line_flat[150]}
  254.5 {iq_line_flat[168] iq_line_flat[187] iq_line_flat[198]}
  254.7 {iq_line_flat[262]}
  254.8 {iq_line_flat[270] iq_line_flat[288]}
  254.9 {iq_line_flat[140] iq_line_flat[179] iq_line_flat[296]}
  255.0 {iq_line_flat[328]}
  255.1 {iq_line_flat[8] iq_line_flat[300]}
  255.2 {iq_line_flat[105] iq_line_flat[106]}
  255.3 {iq_line_flat[26]}
  255.4 {iq_line_flat[224] iq_line_flat[309]}
  255.6 {iq_line_flat[194] iq_line_flat[245] iq_line_flat[294] iq_line_flat[304]}
  255.7 {iq_line_flat[6] iq_line_flat[35] iq_line_flat[220]}
  255.9 {iq_line_flat[181] iq_line_flat[322] iq_line_flat[327]}
  256.2 {iq_line_flat[164] iq_line_flat[209]}
  256.3 {iq_line_flat[206] iq_line_flat[250]}
  256.6 {iq_line_flat[302]}
  256.7 {iq_line_flat[166] iq_line_flat[232]}
  256.8 {iq_line_flat[12] iq_line_flat[185] iq_line_flat[316]}
  256.9 {iq_line_flat[29] iq_line_flat[229] iq_line_flat[233]}
  257.0 {iq_line_flat[14] iq_line_flat[311]}
  257.2 {iq_line_flat[329]}
  257.3 {iq_line_flat[195] iq_line_flat[203]}
  257.4 {iq_line_flat[334]}
  257.6 {iq_line_flat[298]}
  257.8 {iq_line_flat[315]}
  257.9 {iq_line_flat[205]}
  258.2 {iq_line_flat[184] iq_line_flat[189]}
  258.8 {iq_line_flat[200]}
  259.0 {iq_line_flat[34]}
  259.5 {iq_line_flat[163]}
  259.6 {iq_line_flat[321]}
  259.7 {iq_line_flat[144]}
  259.8 {iq_line_flat[38]}
  260.1 {iq_line_flat[162]}
  261.0 {iq_line_flat[312]}
  261.2 {iq_line_flat[183]}
  261.4 {iq_line_flat[152]}
  261.6 {iq_line_flat[173]}
  262.2 {iq_line_flat[314]}
  263.0 {iq_line_flat[258]}
  263.1 {iq_line_flat[335]}
  726.4 {snp_crd_return[1]}
  738.2 {snp_crd_return[0]}
  793.8 {vb_dat_line[4]}
  794.9 {vb_dat_line[39]}
  795.0 {vb_dat_line[9] vb_dat_line[14]}
  795.2 {vb_dat_line[31]}
  795.3 {vb_dat_line[18]}
  795.6 {vb_dat_line[5] vb_dat_line[23]}
  795.7 {vb_dat_line[10]}
  795.8 {vb_dat_line[17]}
  795.9 {vb_dat_line[33] vb_dat_line[41]}
  796.4 {snp_dat_valid}
  796.5 {vb_dat_line[11]}
  796.6 {vb_dat_line[22]}
  796.8 {vb_dat_line[30]}
  797.0 {vb_dat_line[15]}
  797.2 {vb_dat_line[1]}
  797.4 {vb_dat_line[21]}
  797.7 {vb_dat_line[28]}
  797.9 {vb_dat_line[32]}
  798.2 {vb_dat_line[0]}
  799.0 {vb_dat_line[3]}
  799.5 {vb_dat_line[34] vb_dat_line[35]}
  799.9 {vb_dat_line[40]}
  800.8 {vb_dat_line[19]}
  801.3 {vb_dat_line[7]}
  801.4 {vb_dat_line[24]}
  802.0 {vb_dat_line[8]}
  802.3 {vb_dat_line[2] vb_dat_line[12]}
  802.4 {vb_dat_line[38]}
  803.1 {vb_dat_line[13]}
  803.4 {vb_dat_line[37]}
  804.8 {vb_dat_line[29]}
  806.7 {vb_dat_line[25]}
  807.9 {vb_dat_line[20]}
  808.0 {vb_dat_line[6]}
  810.3 {vb_dat_line[16]}
  812.0 {vb_dat_line[26]}
  814.7 {vb_dat_line[36]}
  818.1 {vb_dat_line[27]}
  881.7 {vb_dat_valid}
  905.0 {snp_rsp_valid}
  950.7 {vb_req_line[23]}
  952.4 {vb_req_line[14]}
  952.6 {vb_req_line[10]}
  954.7 {vb_req_line[41]}
  955.4 {vb_req_line[5]}
  956.0 {vb_req_line[26]}
  957.3 {vb_req_line[4]}
  958.5 {vb_req_line[34]}
  963.8 {vb_req_line[39]}
  964.7 {vb_req_line[20]}
  964.8 {vb_req_line[29]}
  965.0 {vb_req_line[9]}
  965.6 {vb_req_line[32]}
  965.8 {vb_req_line[8]}
  966.0 {vb_req_line[36]}
  966.1 {vb_req_line[28]}
  966.4 {vb_req_line[21]}
  966.5 {vb_req_line[19]}
  966.6 {vb_req_line[15]}
  966.8 {vb_req_line[27]}
  967.3 {vb_req_line[12]}
  967.9 {vb_req_line[33]}
  968.0 {vb_req_line[17]}
  968.3 {vb_req_line[0]}
  968.5 {vb_req_line[16]}
  968.7 {vb_req_line[2] vb_req_line[13]}
  968.8 {vb_req_line[30]}
  969.1 {vb_req_line[3]}
  969.2 {vb_req_line[11]}
  969.5 {vb_req_line[7]}
  969.7 {vb_req_line[24]}
  970.1 {vb_req_line[37]}
  970.2 {vb_req_line[18]}
  971.0 {vb_req_line[25]}
  971.6 {vb_req_line[1]}
  971.7 {vb_req_line[22]}
  971.8 {vb_req_line[31]}
  972.8 {vb_req_line[40]}
  974.5 {vb_req_line[6]}
  974.9 {vb_req_line[38]}
  985.3 {vb_req_line[35]}
  1268.8 {mshr_dat_crd_return[0]}
  1308.2 {mshr_dat_crd_return[1]}
  1357.3 {mshr_req_valid}
  1415.0 {vb_req_valid}
  1507.7 {mshr_ack_valid}
  1510.3 {mshr_ack_queued}
  1560.5 {mshr_req_queued}
  2047.5 {vb_req_op[2]}
  2127.8 {vb_dat_beat}
  2215.0 {vb_dat_txn[5]}
  2223.4 {vb_dat_txn[1] vb_dat_txn[2] vb_dat_txn[3] vb_dat_txn[4]}
  2223.8 {vb_dat_txn[0]}
  2228.9 {vb_dat_data[255]}
  2236.7 {vb_dat_data[0] vb_dat_data[1] vb_dat_data[2] vb_dat_data[3]}
  2237.0 {vb_dat_data[6] vb_dat_data[7] vb_dat_data[8] vb_dat_data[9] vb_dat_data[10] vb_dat_data[11] vb_dat_data[12] vb_dat_data[13] vb_dat_data[14]}
  2237.1 {vb_dat_data[4] vb_dat_data[5]}
  2257.1 {snp_dat_beat}
  2267.3 {vb_dat_state[1]}
  2268.1 {vb_dat_state[2]}
  2276.1 {vb_dat_state[0]}
  2282.2 {vb_dat_data[26] vb_dat_data[27] vb_dat_data[28] vb_dat_data[29] vb_dat_data[30] vb_dat_data[31] vb_dat_data[32] vb_dat_data[33] vb_dat_data[34] vb_dat_data[35] vb_dat_data[36] vb_dat_data[37] vb_dat_data[38] vb_dat_data[39] vb_dat_data[40] vb_dat_data[41] vb_dat_data[42] vb_dat_data[43] vb_dat_data[44] vb_dat_data[45] vb_dat_data[46] vb_dat_data[47] vb_dat_data[48] vb_dat_data[49] vb_dat_data[50] vb_dat_data[51] vb_dat_data[52] vb_dat_data[53] vb_dat_data[54] vb_dat_data[55] vb_dat_data[56] vb_dat_data[57] vb_dat_data[58] vb_dat_data[59] vb_dat_data[60] vb_dat_data[61] vb_dat_data[62] vb_dat_data[63] vb_dat_data[64] vb_dat_data[65] vb_dat_data[66] vb_dat_data[67] vb_dat_data[68] vb_dat_data[69] vb_dat_data[70] vb_dat_data[71] vb_dat_data[72] vb_dat_data[73] vb_dat_data[74] vb_dat_data[75] vb_dat_data[76] vb_dat_data[77] vb_dat_data[78] vb_dat_data[79] vb_dat_data[80] vb_dat_data[81] vb_dat_data[82] vb_dat_data[83] vb_dat_data[84] vb_dat_data[85] vb_dat_data[86] vb_dat_data[87] vb_dat_data[88] vb_dat_data[89] vb_dat_data[90] vb_dat_data[91] vb_dat_data[92] vb_dat_data[93] vb_dat_data[94] vb_dat_data[95] vb_dat_data[96] vb_dat_data[97] vb_dat_data[98] vb_dat_data[99] vb_dat_data[100] vb_dat_data[101] vb_dat_data[102] vb_dat_data[103] vb_dat_data[104] vb_dat_data[105] vb_dat_data[106] vb_dat_data[107] vb_dat_data[108] vb_dat_data[109] vb_dat_data[110] vb_dat_data[111] vb_dat_data[112] vb_dat_data[113] vb_dat_data[114] vb_dat_data[115] vb_dat_data[116] vb_dat_data[117] vb_dat_data[118] vb_dat_data[119] vb_dat_data[120] vb_dat_data[121] vb_dat_data[122] vb_dat_data[123] vb_dat_data[124] vb_dat_data[125] vb_dat_data[126] vb_dat_data[127] vb_dat_data[128] vb_dat_data[129] vb_dat_data[130] vb_dat_data[131] vb_dat_data[132] vb_dat_data[133] vb_dat_data[134] vb_dat_data[135] vb_dat_data[136] vb_dat_data[137] vb_dat_data[138] vb_dat_data[139] vb_dat_data[140] vb_dat_data[141] vb_dat_data[142] vb_dat_data[143] vb_dat_data[144] vb_dat_data[145] vb_dat_data[146] vb_dat_data[147] vb_dat_data[148] vb_dat_data[149] vb_dat_data[150] vb_dat_data[151] vb_dat_data[152] vb_dat_data[153] vb_dat_data[154] vb_dat_data[155] vb_dat_data[156] vb_dat_data[157] vb_dat_data[158] vb_dat_data[159] vb_dat_data[160] vb_dat_data[161] vb_dat_data[162] vb_dat_data[163] vb_dat_data[164] vb_dat_data[165] vb_dat_data[166] vb_dat_data[167] vb_dat_data[168] vb_dat_data[169] vb_dat_data[170] vb_dat_data[171] vb_dat_data[172] vb_dat_data[173] vb_dat_data[174] vb_dat_data[175] vb_dat_data[176] vb_dat_data[177] vb_dat_data[178] vb_dat_data[179] vb_dat_data[180] vb_dat_data[181] vb_dat_data[182] vb_dat_data[183] vb_dat_data[184] vb_dat_data[185] vb_dat_data[186] vb_dat_data[187] vb_dat_data[188] vb_dat_data[189] vb_dat_data[190] vb_dat_data[191] vb_dat_data[192] vb_dat_data[193] vb_dat_data[194] vb_dat_data[195] vb_dat_data[196] vb_dat_data[197] vb_dat_data[198] vb_dat_data[199] vb_dat_data[200] vb_dat_data[201] vb_dat_data[202] vb_dat_data[203] vb_dat_data[204] vb_dat_data[205] vb_dat_data[206] vb_dat_data[207] vb_dat_data[208] vb_dat_data[209] vb_dat_data[210] vb_dat_data[211] vb_dat_data[212] vb_dat_data[213] vb_dat_data[214] vb_dat_data[215] vb_dat_data[216] vb_dat_data[217] vb_dat_data[218] vb_dat_data[219] vb_dat_data[220] vb_dat_data[221] vb_dat_data[222] vb_dat_data[223] vb_dat_data[224] vb_dat_data[225]}
  2282.4 {vb_dat_data[226] vb_dat_data[227] vb_dat_data[228] vb_dat_data[229] vb_dat_data[230] vb_dat_data[231] vb_dat_data[232] vb_dat_data[233] vb_dat_data[234] vb_dat_data[235] vb_dat_data[236] vb_dat_data[237] vb_dat_data[238] vb_dat_data[239] vb_dat_data[240] vb_dat_data[241] vb_dat_data[242] vb_dat_data[243] vb_dat_data[244] vb_dat_data[245]}
  2282.8 {vb_dat_data[246] vb_dat_data[247] vb_dat_data[248] vb_dat_data[249] vb_dat_data[250] vb_dat_data[251] vb_dat_data[252] vb_dat_data[253] vb_dat_data[254]}
  2333.9 {vb_dat_data[15] vb_dat_data[16] vb_dat_data[17] vb_dat_data[18] vb_dat_data[19] vb_dat_data[20] vb_dat_data[21] vb_dat_data[22] vb_dat_data[23] vb_dat_data[24] vb_dat_data[25]}
  2353.7 {vb_req_txn[5]}
  2354.1 {vb_req_txn[0] vb_req_txn[1] vb_req_txn[2] vb_req_txn[3] vb_req_txn[4]}
  2360.2 {snp_dat_txn[7]}
  2360.9 {snp_dat_txn[6]}
  2370.7 {vb_req_op[0] vb_req_op[1]}
  2376.9 {snp_dat_line[4] snp_dat_line[6]}
  2389.4 {snp_dat_line[41] snp_dat_txn[5]}
  2389.7 {snp_dat_line[1] snp_dat_line[2] snp_dat_line[5] snp_dat_line[11] snp_dat_line[18] snp_dat_line[19] snp_dat_line[20] snp_dat_line[21] snp_dat_line[23] snp_dat_line[24] snp_dat_line[25] snp_dat_line[34]}
  2389.8 {snp_dat_line[0] snp_dat_line[9] snp_dat_line[12] snp_dat_line[13] snp_dat_line[14] snp_dat_line[15] snp_dat_line[26] snp_dat_line[27] snp_dat_line[29] snp_dat_line[31] snp_dat_line[32]}
  2390.5 {snp_dat_line[39] snp_dat_txn[0] snp_dat_txn[1] snp_dat_txn[2] snp_dat_txn[3]}
  2390.7 {snp_dat_line[7] snp_dat_line[8] snp_dat_line[16] snp_dat_line[17] snp_dat_line[22] snp_dat_line[36] snp_dat_line[38] snp_dat_line[40]}
  2390.8 {snp_dat_line[3] snp_dat_line[10] snp_dat_line[28] snp_dat_line[30] snp_dat_line[33] snp_dat_txn[4]}
  2391.0 {snp_dat_line[35] snp_dat_line[37]}
  2424.8 {snp_rsp_line[13]}
  2425.8 {snp_rsp_line[7] snp_rsp_line[10] snp_rsp_line[12]}
  2426.6 {snp_rsp_line[4] snp_rsp_line[22]}
  2426.9 {snp_rsp_line[26] snp_rsp_txn[1]}
  2427.1 {snp_rsp_line[28] snp_rsp_line[36]}
  2427.2 {snp_rsp_line[0] snp_rsp_line[5] snp_rsp_line[15] snp_rsp_line[18] snp_rsp_line[20] snp_rsp_line[23] snp_rsp_line[30] snp_rsp_line[31] snp_rsp_line[32] snp_rsp_line[37] snp_rsp_line[41] snp_rsp_txn[0] snp_rsp_txn[4]}
  2427.3 {snp_rsp_line[6] snp_rsp_line[8] snp_rsp_line[14] snp_rsp_line[29]}
  2428.0 {snp_rsp_line[21] snp_rsp_line[24] snp_rsp_line[27] snp_rsp_line[38] snp_rsp_line[39] snp_rsp_line[40] snp_rsp_txn[2]}
  2428.1 {snp_rsp_line[1] snp_rsp_line[2] snp_rsp_line[3] snp_rsp_line[9] snp_rsp_line[11] snp_rsp_line[16] snp_rsp_line[17] snp_rsp_line[19] snp_rsp_line[25] snp_rsp_line[33] snp_rsp_line[34] snp_rsp_line[35] snp_rsp_txn[3] snp_rsp_txn[5]}
  2430.3 {mshr_req_retain}
  2447.6 {mshr_req_op[0]}
  2452.9 {mshr_req_line[4] mshr_req_line[16] mshr_req_line[19] mshr_req_line[22] mshr_req_line[36] mshr_req_line[41]}
  2453.0 {mshr_req_line[37] mshr_req_line[38] mshr_req_line[39] mshr_req_line[40]}
  2453.2 {mshr_req_line[7] mshr_req_line[8] mshr_req_line[9] mshr_req_line[10] mshr_req_line[11] mshr_req_line[12] mshr_req_line[13] mshr_req_line[14] mshr_req_line[15] mshr_req_line[17] mshr_req_line[18] mshr_req_line[20] mshr_req_line[21] mshr_req_line[23] mshr_req_line[24] mshr_req_line[25] mshr_req_line[26] mshr_req_line[27] mshr_req_line[28] mshr_req_line[29] mshr_req_line[30] mshr_req_line[31] mshr_req_line[32] mshr_req_line[33] mshr_req_line[34] mshr_req_line[35]}
  2453.3 {mshr_req_line[0] mshr_req_line[1] mshr_req_line[2] mshr_req_line[3] mshr_req_line[5] mshr_req_line[6]}
  2455.0 {mshr_req_txn[3]}
  2455.1 {mshr_req_txn[0] mshr_req_txn[1] mshr_req_txn[2]}
  2458.1 {mshr_req_op[1]}
  2465.1 {snp_dat_data[0] snp_dat_data[1] snp_dat_data[2] snp_dat_data[3] snp_dat_data[4] snp_dat_data[5] snp_dat_data[6] snp_dat_data[255]}
  2465.4 {snp_dat_data[7] snp_dat_data[8] snp_dat_data[9] snp_dat_data[10] snp_dat_data[11] snp_dat_data[12] snp_dat_data[13] snp_dat_data[14]}
  2465.8 {snp_dat_data[15] snp_dat_data[16] snp_dat_data[17] snp_dat_data[18] snp_dat_data[19] snp_dat_data[20] snp_dat_data[21] snp_dat_data[22] snp_dat_data[23] snp_dat_data[24] snp_dat_data[25] snp_dat_data[26] snp_dat_data[27] snp_dat_data[28] snp_dat_data[29] snp_dat_data[30] snp_dat_data[31] snp_dat_data[32] snp_dat_data[33] snp_dat_data[34] snp_dat_data[35] snp_dat_data[36]}
  2488.2 {snp_dat_data[237] snp_dat_data[238] snp_dat_data[239] snp_dat_data[240] snp_dat_data[241] snp_dat_data[242] snp_dat_data[243] snp_dat_data[244] snp_dat_data[245] snp_dat_data[246]}
  2488.5 {snp_dat_data[37] snp_dat_data[38] snp_dat_data[39] snp_dat_data[40] snp_dat_data[41] snp_dat_data[42] snp_dat_data[43] snp_dat_data[44] snp_dat_data[45] snp_dat_data[46] snp_dat_data[47] snp_dat_data[48] snp_dat_data[49] snp_dat_data[50] snp_dat_data[51] snp_dat_data[52] snp_dat_data[53] snp_dat_data[54] snp_dat_data[55] snp_dat_data[56] snp_dat_data[57] snp_dat_data[58] snp_dat_data[59] snp_dat_data[60] snp_dat_data[61] snp_dat_data[62] snp_dat_data[63] snp_dat_data[64] snp_dat_data[65] snp_dat_data[66] snp_dat_data[67] snp_dat_data[68] snp_dat_data[69] snp_dat_data[70] snp_dat_data[71] snp_dat_data[72] snp_dat_data[73] snp_dat_data[74] snp_dat_data[75] snp_dat_data[76] snp_dat_data[77] snp_dat_data[78] snp_dat_data[79] snp_dat_data[80] snp_dat_data[81] snp_dat_data[82] snp_dat_data[83] snp_dat_data[84] snp_dat_data[85] snp_dat_data[86] snp_dat_data[87] snp_dat_data[88] snp_dat_data[89] snp_dat_data[90] snp_dat_data[91] snp_dat_data[92] snp_dat_data[93] snp_dat_data[94] snp_dat_data[95] snp_dat_data[96] snp_dat_data[97] snp_dat_data[98] snp_dat_data[99] snp_dat_data[100] snp_dat_data[101] snp_dat_data[102] snp_dat_data[103] snp_dat_data[104] snp_dat_data[105] snp_dat_data[106] snp_dat_data[107] snp_dat_data[108] snp_dat_data[109] snp_dat_data[110] snp_dat_data[111] snp_dat_data[112] snp_dat_data[113] snp_dat_data[114] snp_dat_data[215] snp_dat_data[216] snp_dat_data[217] snp_dat_data[218] snp_dat_data[219] snp_dat_data[220] snp_dat_data[221] snp_dat_data[222] snp_dat_data[223] snp_dat_data[224] snp_dat_data[225] snp_dat_data[226] snp_dat_data[227] snp_dat_data[228] snp_dat_data[229] snp_dat_data[230] snp_dat_data[231] snp_dat_data[232] snp_dat_data[233] snp_dat_data[234] snp_dat_data[235] snp_dat_data[236]}
  2488.8 {snp_dat_data[115] snp_dat_data[116] snp_dat_data[117] snp_dat_data[118] snp_dat_data[119] snp_dat_data[120] snp_dat_data[121] snp_dat_data[122] snp_dat_data[123] snp_dat_data[124] snp_dat_data[125] snp_dat_data[126] snp_dat_data[127] snp_dat_data[128] snp_dat_data[129] snp_dat_data[130] snp_dat_data[131] snp_dat_data[132] snp_dat_data[133] snp_dat_data[134] snp_dat_data[135] snp_dat_data[136] snp_dat_data[137] snp_dat_data[138] snp_dat_data[139] snp_dat_data[140] snp_dat_data[141] snp_dat_data[142] snp_dat_data[143] snp_dat_data[144] snp_dat_data[145] snp_dat_data[146] snp_dat_data[147] snp_dat_data[148] snp_dat_data[149] snp_dat_data[150] snp_dat_data[151] snp_dat_data[152] snp_dat_data[153] snp_dat_data[154] snp_dat_data[155] snp_dat_data[156] snp_dat_data[157] snp_dat_data[158] snp_dat_data[159] snp_dat_data[160] snp_dat_data[161] snp_dat_data[162] snp_dat_data[163] snp_dat_data[164] snp_dat_data[165] snp_dat_data[166] snp_dat_data[167] snp_dat_data[168] snp_dat_data[169] snp_dat_data[170] snp_dat_data[171] snp_dat_data[172] snp_dat_data[173] snp_dat_data[174] snp_dat_data[175] snp_dat_data[176] snp_dat_data[177] snp_dat_data[178] snp_dat_data[179] snp_dat_data[180] snp_dat_data[181] snp_dat_data[182] snp_dat_data[183] snp_dat_data[184] snp_dat_data[185] snp_dat_data[186] snp_dat_data[187] snp_dat_data[188] snp_dat_data[189] snp_dat_data[190] snp_dat_data[191] snp_dat_data[192] snp_dat_data[193] snp_dat_data[194] snp_dat_data[195] snp_dat_data[196] snp_dat_data[197] snp_dat_data[198] snp_dat_data[199] snp_dat_data[200] snp_dat_data[201] snp_dat_data[202] snp_dat_data[203] snp_dat_data[204] snp_dat_data[205] snp_dat_data[206] snp_dat_data[207] snp_dat_data[208] snp_dat_data[209] snp_dat_data[210] snp_dat_data[211] snp_dat_data[212] snp_dat_data[213] snp_dat_data[214] snp_dat_data[247] snp_dat_data[248] snp_dat_data[249] snp_dat_data[250] snp_dat_data[251] snp_dat_data[252] snp_dat_data[253] snp_dat_data[254]}
  2529.6 {snp_rsp_state[0]}
  2530.3 {snp_rsp_txn[7]}
  2530.4 {snp_rsp_dirty snp_rsp_state[2]}
  2530.9 {snp_rsp_data}
  2531.0 {snp_rsp_state[1]}
  2532.0 {snp_rsp_txn[6]}
  2546.3 {mshr_ack_line[35]}
  2549.7 {mshr_ack_line[0] mshr_ack_line[1] mshr_ack_line[2] mshr_ack_line[3] mshr_ack_line[4] mshr_ack_line[41]}
  2549.8 {mshr_ack_line[36] mshr_ack_line[37] mshr_ack_line[38] mshr_ack_line[39] mshr_ack_line[40]}
  2551.1 {mshr_ack_txn[0] mshr_ack_txn[1] mshr_ack_txn[2] mshr_ack_txn[3]}
  2559.2 {mshr_ack_line[6] mshr_ack_line[7] mshr_ack_line[8] mshr_ack_line[9] mshr_ack_line[10] mshr_ack_line[11] mshr_ack_line[12] mshr_ack_line[13] mshr_ack_line[14] mshr_ack_line[16] mshr_ack_line[17] mshr_ack_line[18] mshr_ack_line[19] mshr_ack_line[20] mshr_ack_line[21] mshr_ack_line[22] mshr_ack_line[23] mshr_ack_line[24] mshr_ack_line[25] mshr_ack_line[26] mshr_ack_line[27] mshr_ack_line[28] mshr_ack_line[29] mshr_ack_line[30] mshr_ack_line[31] mshr_ack_line[32] mshr_ack_line[33] mshr_ack_line[34]}
  2559.4 {mshr_ack_line[5] mshr_ack_line[15]}
}

set unit_output_budgets(jl2_fabric_if) {
  444.2 {mshr_req_blocked}
  455.2 {mshr_ack_blocked}
  464.6 {snp_rsp_sent}
  607.0 {vb_req_sent}
  671.0 {vb_req_blocked}
  863.8 {mshr_dat_data[*]}
  892.6 {mshr_req_sent}
  930.4 {mshr_ack_sent}
  1136.3 {snp_dat_sent}
  1201.5 {vb_dat_sent}
  1250.9 {err_line[4] err_line[5] err_line[6] err_line[7] err_line[8] err_line[9] err_line[10] err_line[11] err_line[13] err_line[14] err_line[15] err_line[16] err_line[17] err_line[18] err_line[19] err_line[20] err_line[21] err_line[22] err_line[23] err_line[24] err_line[25] err_line[26] err_line[27] err_line[28] err_line[29] err_line[30] err_line[31] err_line[32] err_line[33] err_line[34] err_line[35] err_line[36] err_line[37] err_line[38] err_line[39] err_line[40]}
  1252.5 {err_line[1] err_line[2] err_line[3]}
  1253.4 {err_line[0] err_line[41]}
  1256.5 {err_line[12]}
  1320.2 {snp_in_txn[0] snp_in_txn[1] snp_in_txn[2] snp_in_txn[3] snp_in_txn[4] snp_in_txn[5] snp_in_txn[6]}
  1325.1 {snp_in_txn[7]}
  1367.7 {snp_in_line[8] snp_in_line[10] snp_in_line[12] snp_in_line[20] snp_in_line[26] snp_in_line[33] snp_in_line[34] snp_in_line[35]}
  1368.3 {snp_in_line[7] snp_in_line[9] snp_in_line[13] snp_in_line[14] snp_in_line[15] snp_in_line[16] snp_in_line[17] snp_in_line[18] snp_in_line[19] snp_in_line[21] snp_in_line[22] snp_in_line[23] snp_in_line[24] snp_in_line[25] snp_in_line[27] snp_in_line[28] snp_in_line[29] snp_in_line[30] snp_in_line[31] snp_in_line[32] snp_in_line[36] snp_in_line[37] snp_in_line[38] snp_in_line[40]}
  1369.0 {snp_in_line[39]}
  1372.2 {snp_in_op}
  1387.1 {snp_in_line[11]}
  1391.5 {snp_in_line[41]}
  1573.6 {err_type[0]}
  1647.9 {vb_rsp_line[14]}
  1648.4 {vb_rsp_line[25]}
  1650.8 {vb_rsp_line[30]}
  1660.5 {vb_rsp_line[1]}
  1670.2 {vb_rsp_line[9]}
  1672.3 {vb_rsp_line[16]}
  1673.2 {vb_rsp_line[41]}
  1674.7 {vb_rsp_line[0]}
  1679.6 {vb_rsp_line[18]}
  1679.9 {vb_rsp_line[3]}
  1682.4 {vb_rsp_line[5]}
  1691.4 {vb_rsp_line[2]}
  1695.2 {vb_rsp_line[7]}
  1695.3 {vb_rsp_line[6]}
  1699.2 {vb_rsp_line[37]}
  1700.1 {vb_rsp_line[23]}
  1703.7 {vb_rsp_line[34]}
  1705.1 {mshr_rsp_state[0]}
  1706.3 {vb_rsp_line[35]}
  1707.4 {vb_rsp_line[39]}
  1709.6 {vb_rsp_line[13]}
  1712.2 {vb_rsp_line[40]}
  1713.0 {vb_rsp_line[20]}
  1714.2 {vb_rsp_line[33]}
  1721.2 {vb_rsp_line[22]}
  1721.7 {vb_rsp_line[17]}
  1725.6 {vb_rsp_line[31]}
  1727.2 {vb_rsp_line[12]}
  1731.0 {vb_rsp_line[28]}
  1733.6 {vb_rsp_line[32]}
  1734.3 {vb_rsp_line[38]}
  1740.4 {vb_rsp_line[27]}
  1741.7 {vb_rsp_line[24]}
  1741.9 {err_type[1]}
  1743.0 {vb_rsp_line[8]}
  1747.1 {vb_rsp_line[26]}
  1763.6 {vb_rsp_line[15]}
  1768.6 {vb_rsp_line[19]}
  1772.2 {vb_rsp_line[29]}
  1773.4 {vb_rsp_line[36]}
  1783.6 {vb_rsp_line[4]}
  1784.5 {vb_rsp_line[11]}
  1788.5 {vb_rsp_line[21]}
  1790.4 {vb_rsp_line[10]}
  1791.8 {vb_rsp_txn[4]}
  1797.5 {vb_rsp_txn[3]}
  1834.1 {mshr_rsp_state[2]}
  1837.0 {snp_in_line[0] snp_in_line[2] snp_in_line[5] snp_in_line[6]}
  1841.7 {mshr_rsp_state[1]}
  1860.7 {vb_rsp_txn[5]}
  1918.1 {vb_rsp_valid}
  1952.6 {mshr_rsp_valid}
  1955.5 {vb_rsp_op}
  1979.6 {snp_in_line[4]}
  1985.5 {snp_in_line[1]}
  1989.0 {snp_in_line[3]}
  1998.6 {vb_rsp_txn[0]}
  2001.9 {vb_rsp_txn[1]}
  2008.2 {mshr_rsp_line[39]}
  2010.2 {mshr_rsp_line[23]}
  2012.7 {mshr_rsp_line[21]}
  2015.4 {mshr_rsp_line[16]}
  2024.3 {mshr_rsp_line[5]}
  2027.3 {vb_rsp_txn[2]}
  2028.3 {mshr_rsp_line[19]}
  2031.5 {mshr_rsp_line[7]}
  2031.9 {mshr_rsp_line[28]}
  2032.9 {mshr_rsp_line[38]}
  2033.1 {mshr_rsp_line[24]}
  2036.9 {mshr_rsp_line[14]}
  2038.0 {mshr_rsp_line[30]}
  2040.8 {mshr_rsp_txn[4]}
  2045.5 {mshr_rsp_line[15]}
  2049.5 {mshr_rsp_line[35]}
  2050.2 {mshr_rsp_line[12]}
  2051.1 {mshr_rsp_line[37]}
  2055.0 {mshr_rsp_line[18]}
  2056.2 {mshr_rsp_line[11]}
  2056.3 {mshr_rsp_line[26]}
  2056.4 {mshr_rsp_line[4]}
  2061.9 {mshr_rsp_line[34]}
  2068.5 {mshr_rsp_line[40]}
  2082.9 {mshr_rsp_line[25]}
  2083.4 {mshr_rsp_line[22]}
  2085.8 {mshr_rsp_line[13]}
  2088.6 {mshr_rsp_line[20]}
  2090.0 {mshr_rsp_line[33]}
  2101.6 {err_valid}
  2102.8 {mshr_rsp_line[6]}
  2104.0 {mshr_rsp_line[10]}
  2105.0 {mshr_rsp_line[31]}
  2105.2 {mshr_rsp_line[0]}
  2106.2 {mshr_rsp_line[41]}
  2107.8 {mshr_rsp_line[3]}
  2108.2 {mshr_rsp_line[36]}
  2108.7 {mshr_rsp_line[8]}
  2109.2 {mshr_rsp_line[9]}
  2110.3 {mshr_rsp_line[17]}
  2111.2 {mshr_rsp_line[1]}
  2111.4 {mshr_rsp_txn[5]}
  2118.0 {mshr_rsp_line[29]}
  2123.6 {mshr_rsp_line[2]}
  2139.6 {mshr_rsp_line[27]}
  2146.6 {mshr_rsp_line[32]}
  2173.6 {mshr_rsp_op}
  2206.7 {mshr_rsp_txn[2]}
  2230.3 {mshr_rsp_txn[3]}
  2232.0 {mshr_rsp_txn[0]}
  2248.4 {mshr_rsp_txn[1]}
  2334.3 {mshr_dat_state[0]}
  2359.0 {snp_in_valid}
  2361.4 {mshr_dat_line[10]}
  2368.2 {mshr_dat_state[2]}
  2369.9 {mshr_dat_line[8]}
  2370.2 {mshr_dat_line[41]}
  2370.5 {mshr_dat_line[29]}
  2371.7 {mshr_dat_line[23]}
  2372.2 {mshr_dat_line[38]}
  2388.7 {mshr_dat_line[25]}
  2395.8 {mshr_dat_line[40]}
  2396.4 {mshr_dat_line[11]}
  2398.9 {mshr_dat_line[2]}
  2402.0 {mshr_dat_line[32]}
  2407.5 {mshr_dat_beat}
  2407.9 {mshr_dat_line[31]}
  2408.6 {mshr_dat_line[13]}
  2408.8 {mshr_dat_line[7]}
  2408.9 {mshr_dat_line[34]}
  2411.4 {mshr_dat_line[6]}
  2412.3 {mshr_dat_line[39]}
  2412.6 {mshr_dat_valid}
  2414.9 {mshr_dat_line[28]}
  2415.1 {mshr_dat_line[24]}
  2415.2 {mshr_dat_line[21]}
  2415.3 {mshr_dat_line[37]}
  2416.2 {mshr_dat_line[14]}
  2416.8 {mshr_dat_line[35]}
  2417.4 {mshr_dat_line[1] mshr_dat_line[30]}
  2417.5 {mshr_dat_line[26]}
  2420.8 {mshr_dat_line[33]}
  2425.4 {mshr_dat_line[19]}
  2426.7 {mshr_dat_line[4]}
  2427.5 {mshr_dat_line[5]}
  2428.7 {mshr_dat_state[1]}
  2431.4 {mshr_dat_line[36]}
  2431.5 {mshr_dat_line[20]}
  2432.2 {mshr_dat_line[27]}
  2433.4 {mshr_dat_line[3]}
  2433.8 {mshr_dat_line[18]}
  2433.9 {mshr_dat_line[9] mshr_dat_line[12]}
  2434.2 {mshr_dat_line[0]}
  2436.2 {mshr_dat_line[22]}
  2436.3 {mshr_dat_txn[5]}
  2436.6 {mshr_dat_line[15]}
  2437.8 {mshr_dat_txn[4]}
  2438.3 {iq_msg_wait}
  2468.2 {mshr_dat_line[17]}
  2474.0 {mshr_dat_line[16]}
  2480.1 {mshr_dat_txn[3]}
  2496.9 {mshr_dat_txn[1]}
  2499.1 {mshr_dat_txn[0]}
  2510.5 {mshr_dat_txn[2]}
}

set unit_input_budgets(jl2_regs) {
  222.0 {outstanding[5]}
  230.7 {outstanding[4]}
  231.8 {outstanding[3]}
  232.9 {outstanding[1]}
  243.8 {outstanding[0]}
  246.4 {outstanding[2]}
  249.3 {init_done}
  676.4 {fabric_err_valid}
  688.1 {iq_count[0]}
  732.0 {victim_busy[0]}
  737.3 {snoop_busy[3]}
  768.4 {iq_count[3]}
  769.6 {iq_count[1]}
  788.1 {victim_err_valid}
  788.9 {victim_busy[3]}
  838.5 {iq_count[2]}
  849.0 {snoop_busy[0]}
  872.4 {victim_busy[2]}
  907.9 {victim_busy[1]}
  914.0 {mshr_busy[0]}
  917.1 {snoop_busy[1]}
  948.5 {snoop_busy[2]}
  1015.6 {victim_err_line[0] victim_err_line[1] victim_err_line[2] victim_err_line[3]}
  1016.9 {victim_err_line[4] victim_err_line[5] victim_err_line[6] victim_err_line[7] victim_err_line[8] victim_err_line[9] victim_err_line[10] victim_err_line[11] victim_err_line[12] victim_err_line[13] victim_err_line[14] victim_err_line[15] victim_err_line[16] victim_err_line[17] victim_err_line[18] victim_err_line[19] victim_err_line[20] victim_err_line[21] victim_err_line[22] victim_err_line[23] victim_err_line[24] victim_err_line[25] victim_err_line[26] victim_err_line[27] victim_err_line[28] victim_err_line[29] victim_err_line[30] victim_err_line[31] victim_err_line[32] victim_err_line[33] victim_err_line[34] victim_err_line[35] victim_err_line[36] victim_err_line[37] victim_err_line[38] victim_err_line[39] victim_err_line[40]}
  1026.5 {victim_err_line[41]}
  1036.1 {fabric_err_type[1]}
  1036.4 {mshr_busy[1]}
  1130.7 {mshr_busy[4]}
  1144.3 {victim_err_type[1]}
  1166.1 {mshr_busy[2]}
  1204.4 {fabric_err_type[0]}
  1210.8 {mshr_busy[3]}
  1314.5 {victim_err_type[0]}
  1383.9 {mshr_err_valid}
  1437.7 {mshr_err_type[0]}
  1521.5 {fabric_err_line[12]}
  1524.6 {fabric_err_line[0] fabric_err_line[41]}
  1525.5 {fabric_err_line[1] fabric_err_line[2] fabric_err_line[3]}
  1527.1 {fabric_err_line[4] fabric_err_line[5] fabric_err_line[6] fabric_err_line[7] fabric_err_line[8] fabric_err_line[9] fabric_err_line[10] fabric_err_line[11] fabric_err_line[13] fabric_err_line[14] fabric_err_line[15] fabric_err_line[16] fabric_err_line[17] fabric_err_line[18] fabric_err_line[19] fabric_err_line[20] fabric_err_line[21] fabric_err_line[22] fabric_err_line[23] fabric_err_line[24] fabric_err_line[25] fabric_err_line[26] fabric_err_line[27] fabric_err_line[28] fabric_err_line[29] fabric_err_line[30] fabric_err_line[31] fabric_err_line[32] fabric_err_line[33] fabric_err_line[34] fabric_err_line[35] fabric_err_line[36] fabric_err_line[37] fabric_err_line[38] fabric_err_line[39] fabric_err_line[40]}
  1574.2 {mshr_err_line[0]}
  1579.2 {mshr_err_line[1]}
  1583.7 {mshr_err_line[41]}
  1605.3 {mshr_err_type[2]}
  1614.8 {mshr_err_type[1]}
  1674.2 {mshr_err_line[2]}
  1674.8 {mshr_err_line[3]}
  1693.8 {mshr_err_line[4] mshr_err_line[5] mshr_err_line[6] mshr_err_line[7] mshr_err_line[8] mshr_err_line[9] mshr_err_line[10] mshr_err_line[11] mshr_err_line[12] mshr_err_line[13] mshr_err_line[14] mshr_err_line[15] mshr_err_line[16] mshr_err_line[17] mshr_err_line[18] mshr_err_line[19] mshr_err_line[20] mshr_err_line[21] mshr_err_line[22] mshr_err_line[23] mshr_err_line[24] mshr_err_line[25] mshr_err_line[26] mshr_err_line[27] mshr_err_line[28] mshr_err_line[29] mshr_err_line[30] mshr_err_line[31] mshr_err_line[32] mshr_err_line[33]}
  1694.5 {mshr_err_line[34] mshr_err_line[35] mshr_err_line[36] mshr_err_line[37] mshr_err_line[38] mshr_err_line[39] mshr_err_line[40]}
}

set unit_output_budgets(jl2_regs) {
}
