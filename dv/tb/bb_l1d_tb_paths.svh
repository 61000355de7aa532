// Array probe paths

// A data read counts when the bank wrapper is enabled for a read that the pipeline issued for a
// load; install, victim copy and snoop reads are left out.
`define BB_L1D_TB_DATA_READ_0 (dut.u_arrays.g_bank[0].u_bank.req_i && !dut.u_arrays.g_bank[0].u_bank.we_i && dut.u_arrays.bank_pipe_rd_sel[0] && dut.u_arrays.lsu_arr_bank_rd_load_i)
`define BB_L1D_TB_DATA_READ_1 (dut.u_arrays.g_bank[1].u_bank.req_i && !dut.u_arrays.g_bank[1].u_bank.we_i && dut.u_arrays.bank_pipe_rd_sel[1] && dut.u_arrays.lsu_arr_bank_rd_load_i)
`define BB_L1D_TB_DATA_READ_2 (dut.u_arrays.g_bank[2].u_bank.req_i && !dut.u_arrays.g_bank[2].u_bank.we_i && dut.u_arrays.bank_pipe_rd_sel[2] && dut.u_arrays.lsu_arr_bank_rd_load_i)
`define BB_L1D_TB_DATA_READ_3 (dut.u_arrays.g_bank[3].u_bank.req_i && !dut.u_arrays.g_bank[3].u_bank.we_i && dut.u_arrays.bank_pipe_rd_sel[3] && dut.u_arrays.lsu_arr_bank_rd_load_i)
`define BB_L1D_TB_TAG_ENABLE_0 (dut.u_arrays.g_tag[0].u_tag.req_i)
`define BB_L1D_TB_TAG_ENABLE_1 (dut.u_arrays.g_tag[1].u_tag.req_i)
`define BB_L1D_TB_TAG_ENABLE_2 (dut.u_arrays.g_tag[2].u_tag.req_i)
`define BB_L1D_TB_TAG_ENABLE_3 (dut.u_arrays.g_tag[3].u_tag.req_i)
