// Bushbaby home node top level

module bb_home
  import bb_fabric_pkg::*;
  import bb_home_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Cache ports: link state
    input  logic [CACHES-1:0] l1d_home_link_up_i,
    output logic [CACHES-1:0] home_l1d_link_up_o,

    // Cache ports: REQ
    input  logic      [CACHES-1:0] l1d_home_req_valid_i,
    input  req_flit_t [CACHES-1:0] l1d_home_req_i,
    output logic      [CACHES-1:0] home_l1d_req_credit_o,

    // Cache ports: SNP
    output logic      [CACHES-1:0] home_l1d_snp_valid_o,
    output snp_flit_t [CACHES-1:0] home_l1d_snp_o,
    input  logic      [CACHES-1:0] l1d_home_snp_credit_i,

    // Cache ports: SRSP
    input  logic       [CACHES-1:0] l1d_home_srsp_valid_i,
    input  srsp_flit_t [CACHES-1:0] l1d_home_srsp_i,
    output logic       [CACHES-1:0] home_l1d_srsp_credit_o,

    // Cache ports: DAT
    output logic      [CACHES-1:0] home_l1d_dat_valid_o,
    output dat_flit_t [CACHES-1:0] home_l1d_dat_o,
    input  logic      [CACHES-1:0] l1d_home_dat_credit_i,

    // Cache ports: ACK
    input  logic      [CACHES-1:0] l1d_home_ack_valid_i,
    input  ack_flit_t [CACHES-1:0] l1d_home_ack_i,
    output logic      [CACHES-1:0] home_l1d_ack_credit_o,

    // I/O port
    input  logic         io_home_link_up_i,
    output logic         home_io_link_up_o,
    input  logic         io_home_req_valid_i,
    input  io_req_flit_t io_home_req_i,
    output logic         home_io_req_credit_o,
    output logic         home_io_rsp_valid_o,
    output io_rsp_flit_t home_io_rsp_o,
    input  logic         io_home_rsp_credit_i,

    // AXI4 manager
    output logic    home_mem_ar_valid_o,
    output axi_ax_t home_mem_ar_o,
    input  logic    mem_home_ar_ready_i,
    input  logic    mem_home_r_valid_i,
    input  axi_r_t  mem_home_r_i,
    output logic    home_mem_r_ready_o,
    output logic    home_mem_aw_valid_o,
    output axi_ax_t home_mem_aw_o,
    input  logic    mem_home_aw_ready_i,
    output logic    home_mem_w_valid_o,
    output axi_w_t  home_mem_w_o,
    input  logic    mem_home_w_ready_i,
    input  logic    mem_home_b_valid_i,
    input  axi_b_t  mem_home_b_i,
    output logic    home_mem_b_ready_o,

    // APB4 slave
    input  logic                  apb_home_psel_i,
    input  logic                  apb_home_penable_i,
    input  logic                  apb_home_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_home_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_home_pwdata_i,
    input  logic [           3:0] apb_home_pstrb_i,
    input  logic [           2:0] apb_home_pprot_i,
    output logic                  home_apb_pready_o,
    output logic [APB_DATA_W-1:0] home_apb_prdata_o,
    output logic                  home_apb_pslverr_o,

    // Interrupt
    output logic home_irq_o
);

  logic                              rst_sync_n;

  // Endpoint and initialization state
  logic                              dir_init_done;
  logic            [     CACHES-1:0] cport_reset;
  logic                              io_reset;
  logic            [     CACHES-1:0] evict_detached;
  logic            [     CACHES-1:0] evict_scrubbing;
  logic            [     CACHES-1:0] evict_lost;
  lost_count_t                       dir_regs_lost_count;
  logic            [     CACHES-1:0] tbl_cport_quiet;
  logic                              tbl_io_quiet;
  slot_mask_t                        eng_tbl_slot_full;
  line_addr_t      [      SLOTS-1:0] eng_tbl_victim_line;
  cache_mask_t                       eng_evict_snoop_busy;
  slot_mask_t                        eng_evict_slot_busy;

  // Request headers
  logic            [     CACHES-1:0] cport_tbl_req_valid;
  req_hdr_t        [     CACHES-1:0] cport_tbl_req;
  logic            [     CACHES-1:0] tbl_cport_req_credit;
  logic                              io_tbl_req_valid;
  req_hdr_t                          io_tbl_req;
  logic                              tbl_io_req_credit;
  logic            [     CACHES-1:0] cport_tbl_ack_valid;
  ack_flit_t       [     CACHES-1:0] cport_tbl_ack;

  // Eviction headers and writeback staging
  logic            [     CACHES-1:0] cport_evict_hdr_valid;
  evict_hdr_t      [     CACHES-1:0] cport_evict_hdr;
  logic            [     CACHES-1:0] evict_cport_req_credit;
  logic            [     CACHES-1:0] cport_evict_stage_full;
  logic            [     CACHES-1:0] evict_cport_stage_taken;
  logic            [     CACHES-1:0] evict_cport_stage_drop;
  logic            [     CACHES-1:0] mem_cport_stage_done;
  dword_t                            mem_cport_stage_beat;
  data_t           [     CACHES-1:0] cport_mem_stage_data;
  logic            [EVQ_ENTRIES-1:0] evict_pending_valid;
  line_addr_t      [EVQ_ENTRIES-1:0] evict_pending_line;

  // I/O write data
  logic                              io_stage_valid;
  data_t           [     DWORDS-1:0] io_eng_stage_data;
  strb_t           [     DWORDS-1:0] io_eng_stage_strb;
  logic                              eng_io_stage_free;

  // Snoops and responses
  logic            [     CACHES-1:0] eng_cport_snp_valid;
  snp_flit_t       [     CACHES-1:0] eng_cport_snp;
  logic            [     CACHES-1:0] cport_eng_snp_ready;
  logic            [     CACHES-1:0] cport_eng_srsp_valid;
  srsp_flit_t      [     CACHES-1:0] cport_eng_srsp;
  logic            [     CACHES-1:0] eng_cport_dat_valid;
  dat_flit_t       [     CACHES-1:0] eng_cport_dat;
  logic            [     CACHES-1:0] cport_eng_dat_ready;
  logic            [     CACHES-1:0] evict_cport_dat_valid;
  dat_flit_t       [     CACHES-1:0] evict_cport_dat;
  logic            [     CACHES-1:0] cport_evict_dat_ready;
  logic                              eng_io_rsp_valid;
  io_rsp_flit_t                      eng_io_rsp;
  logic                              io_eng_rsp_ready;

  // Admission and slots
  logic                              tbl_eng_admit_valid;
  admit_t                            tbl_eng_admit;
  slot_mask_t                        eng_tbl_slot_done;
  slot_mask_t                        eng_tbl_slot_ack;
  slot_mask_t                        eng_tbl_slot_retry;
  logic                              tbl_eng_ack_wait_ready;

  // Snoop filter
  logic                              tbl_dir_lookup_valid;
  dir_lookup_t                       tbl_dir_lookup;
  logic                              dir_tbl_lookup_ready;
  logic                              dir_eng_lookup_valid;
  dir_lookup_rsp_t                   dir_eng_lookup;
  logic                              eng_dir_delta_valid;
  eng_delta_t                        eng_dir_delta;
  logic                              dir_eng_delta_ready;
  logic                              dir_eng_delta_done_valid;
  slot_id_t                          dir_eng_delta_done_slot;
  slot_mask_t                        eng_dir_hold_valid;
  line_addr_t      [      SLOTS-1:0] eng_dir_hold_line;
  logic                              evict_dir_op_valid;
  evict_dir_op_t                     evict_dir_op;
  logic                              dir_evict_op_ready;
  logic                              dir_evict_rsp_valid;
  evict_dir_rsp_t                    dir_evict_rsp;

  // Memory
  slot_mask_t                        eng_mem_read_valid;
  line_addr_t      [      SLOTS-1:0] eng_mem_read_line;
  logic                              mem_eng_rdata_valid;
  mem_rdata_t                        mem_eng_rdata;
  logic                              eng_mem_write_valid;
  mem_write_t                        eng_mem_write;
  logic                              evict_mem_write_valid;
  mem_write_t                        evict_mem_write;
  slot_mask_t                        mem_eng_write_done;
  slot_id_t                          mem_eng_wdata_slot;
  dword_t                            mem_eng_wdata_beat;
  data_t                             eng_mem_wdata;

  // Events and errors
  logic            [     CACHES-1:0] cport_regs_link_up;
  logic            [     CACHES-1:0] cport_regs_protocol_error;
  logic                              io_regs_protocol_error;
  protocol_error_t                   tbl_regs_protocol_error;
  protocol_error_t                   eng_regs_protocol_error;
  protocol_error_t                   evict_regs_protocol_error;
  table_events_t                     tbl_regs_events;
  engine_events_t                    eng_regs_events;
  evict_events_t                     evict_regs_events;
  mem_events_t                       mem_regs_events;
  logic                              mem_regs_read_error;
  logic                              mem_regs_write_error;
  logic                              eng_regs_busy;

  // Leave the early output clear unused
  // Every cache and the I/O agent must be reset with the home, so no link partner samples its
  // outputs while the reset is asserted.
  /* verilator lint_off PINCONNECTEMPTY */
  bb_reset_sync u_reset_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_sync_n),
      .rst_out_no()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cache ports
  for (genvar cache = 0; cache < CACHES; cache++) begin : g_cache_port
    bb_home_cache_port #(
        .PORT(cache)
    ) u_cache_port (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_sync_n),
        .l1d_home_link_up_i         (l1d_home_link_up_i[cache]),
        .home_l1d_link_up_o         (home_l1d_link_up_o[cache]),
        .l1d_home_req_valid_i       (l1d_home_req_valid_i[cache]),
        .l1d_home_req_i             (l1d_home_req_i[cache]),
        .home_l1d_req_credit_o      (home_l1d_req_credit_o[cache]),
        .home_l1d_snp_valid_o       (home_l1d_snp_valid_o[cache]),
        .home_l1d_snp_o             (home_l1d_snp_o[cache]),
        .l1d_home_snp_credit_i      (l1d_home_snp_credit_i[cache]),
        .l1d_home_srsp_valid_i      (l1d_home_srsp_valid_i[cache]),
        .l1d_home_srsp_i            (l1d_home_srsp_i[cache]),
        .home_l1d_srsp_credit_o     (home_l1d_srsp_credit_o[cache]),
        .home_l1d_dat_valid_o       (home_l1d_dat_valid_o[cache]),
        .home_l1d_dat_o             (home_l1d_dat_o[cache]),
        .l1d_home_dat_credit_i      (l1d_home_dat_credit_i[cache]),
        .l1d_home_ack_valid_i       (l1d_home_ack_valid_i[cache]),
        .l1d_home_ack_i             (l1d_home_ack_i[cache]),
        .home_l1d_ack_credit_o      (home_l1d_ack_credit_o[cache]),
        .dir_cport_init_done_i      (dir_init_done),
        .tbl_cport_quiet_i          (tbl_cport_quiet[cache]),
        .cport_reset_o              (cport_reset[cache]),
        .cport_regs_link_up_o       (cport_regs_link_up[cache]),
        .cport_regs_protocol_error_o(cport_regs_protocol_error[cache]),
        .cport_tbl_req_valid_o      (cport_tbl_req_valid[cache]),
        .cport_tbl_req_o            (cport_tbl_req[cache]),
        .tbl_cport_req_credit_i     (tbl_cport_req_credit[cache]),
        .cport_tbl_ack_valid_o      (cport_tbl_ack_valid[cache]),
        .cport_tbl_ack_o            (cport_tbl_ack[cache]),
        .cport_evict_hdr_valid_o    (cport_evict_hdr_valid[cache]),
        .cport_evict_hdr_o          (cport_evict_hdr[cache]),
        .evict_cport_req_credit_i   (evict_cport_req_credit[cache]),
        .cport_evict_stage_full_o   (cport_evict_stage_full[cache]),
        .evict_cport_stage_taken_i  (evict_cport_stage_taken[cache]),
        .evict_cport_stage_drop_i   (evict_cport_stage_drop[cache]),
        .mem_cport_stage_done_i     (mem_cport_stage_done[cache]),
        .mem_cport_stage_beat_i     (mem_cport_stage_beat),
        .cport_mem_stage_data_o     (cport_mem_stage_data[cache]),
        .eng_cport_snp_valid_i      (eng_cport_snp_valid[cache]),
        .eng_cport_snp_i            (eng_cport_snp[cache]),
        .cport_eng_snp_ready_o      (cport_eng_snp_ready[cache]),
        .cport_eng_srsp_valid_o     (cport_eng_srsp_valid[cache]),
        .cport_eng_srsp_o           (cport_eng_srsp[cache]),
        .eng_cport_dat_valid_i      (eng_cport_dat_valid[cache]),
        .eng_cport_dat_i            (eng_cport_dat[cache]),
        .cport_eng_dat_ready_o      (cport_eng_dat_ready[cache]),
        .evict_cport_dat_valid_i    (evict_cport_dat_valid[cache]),
        .evict_cport_dat_i          (evict_cport_dat[cache]),
        .cport_evict_dat_ready_o    (cport_evict_dat_ready[cache])
    );
  end

  // I/O port
  bb_home_io_port u_io_port (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_sync_n),
      .io_home_link_up_i       (io_home_link_up_i),
      .home_io_link_up_o       (home_io_link_up_o),
      .io_home_req_valid_i     (io_home_req_valid_i),
      .io_home_req_i           (io_home_req_i),
      .home_io_req_credit_o    (home_io_req_credit_o),
      .home_io_rsp_valid_o     (home_io_rsp_valid_o),
      .home_io_rsp_o           (home_io_rsp_o),
      .io_home_rsp_credit_i    (io_home_rsp_credit_i),
      .dir_io_init_done_i      (dir_init_done),
      .tbl_io_quiet_i          (tbl_io_quiet),
      .io_reset_o              (io_reset),
      .io_regs_protocol_error_o(io_regs_protocol_error),
      .io_tbl_req_valid_o      (io_tbl_req_valid),
      .io_tbl_req_o            (io_tbl_req),
      .tbl_io_req_credit_i     (tbl_io_req_credit),
      .io_stage_valid_o        (io_stage_valid),
      .io_eng_stage_data_o     (io_eng_stage_data),
      .io_eng_stage_strb_o     (io_eng_stage_strb),
      .eng_io_stage_free_i     (eng_io_stage_free),
      .eng_io_rsp_valid_i      (eng_io_rsp_valid),
      .eng_io_rsp_i            (eng_io_rsp),
      .io_eng_rsp_ready_o      (io_eng_rsp_ready)
  );

  // Request table
  bb_home_table u_table (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .dir_tbl_init_done_i      (dir_init_done),
      .cport_reset_i            (cport_reset),
      .io_reset_i               (io_reset),
      .cport_tbl_req_valid_i    (cport_tbl_req_valid),
      .cport_tbl_req_i          (cport_tbl_req),
      .tbl_cport_req_credit_o   (tbl_cport_req_credit),
      .io_tbl_req_valid_i       (io_tbl_req_valid),
      .io_tbl_req_i             (io_tbl_req),
      .tbl_io_req_credit_o      (tbl_io_req_credit),
      .io_tbl_stage_valid_i     (io_stage_valid),
      .cport_tbl_ack_valid_i    (cport_tbl_ack_valid),
      .cport_tbl_ack_i          (cport_tbl_ack),
      .evict_pending_valid_i    (evict_pending_valid),
      .evict_pending_line_i     (evict_pending_line),
      .tbl_dir_lookup_valid_o   (tbl_dir_lookup_valid),
      .tbl_dir_lookup_o         (tbl_dir_lookup),
      .dir_tbl_lookup_ready_i   (dir_tbl_lookup_ready),
      .tbl_eng_admit_valid_o    (tbl_eng_admit_valid),
      .tbl_eng_admit_o          (tbl_eng_admit),
      .eng_tbl_slot_done_i      (eng_tbl_slot_done),
      .eng_tbl_slot_ack_i       (eng_tbl_slot_ack),
      .eng_tbl_slot_retry_i     (eng_tbl_slot_retry),
      .eng_tbl_slot_full_i      (eng_tbl_slot_full),
      .eng_tbl_victim_line_i    (eng_tbl_victim_line),
      .tbl_cport_quiet_o        (tbl_cport_quiet),
      .tbl_io_quiet_o           (tbl_io_quiet),
      .tbl_eng_ack_wait_ready_o (tbl_eng_ack_wait_ready),
      .tbl_regs_events_o        (tbl_regs_events),
      .tbl_regs_protocol_error_o(tbl_regs_protocol_error)
  );

  // Snoop filter
  bb_home_dir u_dir (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .dir_init_done_o           (dir_init_done),
      .evict_dir_detached_i      (evict_detached),
      .evict_dir_lost_i          (evict_lost),
      .dir_regs_lost_count_o     (dir_regs_lost_count),
      .tbl_dir_lookup_valid_i    (tbl_dir_lookup_valid),
      .tbl_dir_lookup_i          (tbl_dir_lookup),
      .dir_tbl_lookup_ready_o    (dir_tbl_lookup_ready),
      .dir_eng_lookup_valid_o    (dir_eng_lookup_valid),
      .dir_eng_lookup_o          (dir_eng_lookup),
      .eng_dir_delta_valid_i     (eng_dir_delta_valid),
      .eng_dir_delta_i           (eng_dir_delta),
      .dir_eng_delta_ready_o     (dir_eng_delta_ready),
      .dir_eng_delta_done_valid_o(dir_eng_delta_done_valid),
      .dir_eng_delta_done_slot_o (dir_eng_delta_done_slot),
      .eng_dir_hold_valid_i      (eng_dir_hold_valid),
      .eng_dir_hold_line_i       (eng_dir_hold_line),
      .evict_dir_op_valid_i      (evict_dir_op_valid),
      .evict_dir_op_i            (evict_dir_op),
      .dir_evict_op_ready_o      (dir_evict_op_ready),
      .dir_evict_rsp_valid_o     (dir_evict_rsp_valid),
      .dir_evict_rsp_o           (dir_evict_rsp)
  );

  // Transaction engine
  bb_home_engine u_engine (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .cport_reset_i             (cport_reset),
      .io_reset_i                (io_reset),
      .evict_eng_detached_i      (evict_detached),
      .evict_eng_lost_i          (evict_lost),
      .tbl_eng_admit_valid_i     (tbl_eng_admit_valid),
      .tbl_eng_admit_i           (tbl_eng_admit),
      .eng_tbl_slot_done_o       (eng_tbl_slot_done),
      .eng_tbl_slot_ack_o        (eng_tbl_slot_ack),
      .eng_tbl_slot_retry_o      (eng_tbl_slot_retry),
      .eng_tbl_slot_full_o       (eng_tbl_slot_full),
      .eng_tbl_victim_line_o     (eng_tbl_victim_line),
      .tbl_eng_ack_wait_ready_i  (tbl_eng_ack_wait_ready),
      .dir_eng_lookup_valid_i    (dir_eng_lookup_valid),
      .dir_eng_lookup_i          (dir_eng_lookup),
      .eng_dir_delta_valid_o     (eng_dir_delta_valid),
      .eng_dir_delta_o           (eng_dir_delta),
      .dir_eng_delta_ready_i     (dir_eng_delta_ready),
      .dir_eng_delta_done_valid_i(dir_eng_delta_done_valid),
      .dir_eng_delta_done_slot_i (dir_eng_delta_done_slot),
      .eng_dir_hold_valid_o      (eng_dir_hold_valid),
      .eng_dir_hold_line_o       (eng_dir_hold_line),
      .evict_pending_valid_i     (evict_pending_valid),
      .evict_pending_line_i      (evict_pending_line),
      .eng_cport_snp_valid_o     (eng_cport_snp_valid),
      .eng_cport_snp_o           (eng_cport_snp),
      .cport_eng_snp_ready_i     (cport_eng_snp_ready),
      .cport_eng_srsp_valid_i    (cport_eng_srsp_valid),
      .cport_eng_srsp_i          (cport_eng_srsp),
      .eng_cport_dat_valid_o     (eng_cport_dat_valid),
      .eng_cport_dat_o           (eng_cport_dat),
      .cport_eng_dat_ready_i     (cport_eng_dat_ready),
      .io_eng_stage_valid_i      (io_stage_valid),
      .io_eng_stage_data_i       (io_eng_stage_data),
      .io_eng_stage_strb_i       (io_eng_stage_strb),
      .eng_io_stage_free_o       (eng_io_stage_free),
      .eng_io_rsp_valid_o        (eng_io_rsp_valid),
      .eng_io_rsp_o              (eng_io_rsp),
      .io_eng_rsp_ready_i        (io_eng_rsp_ready),
      .eng_mem_read_valid_o      (eng_mem_read_valid),
      .eng_mem_read_line_o       (eng_mem_read_line),
      .mem_eng_rdata_valid_i     (mem_eng_rdata_valid),
      .mem_eng_rdata_i           (mem_eng_rdata),
      .eng_mem_write_valid_o     (eng_mem_write_valid),
      .eng_mem_write_o           (eng_mem_write),
      .mem_eng_write_done_i      (mem_eng_write_done),
      .mem_eng_wdata_slot_i      (mem_eng_wdata_slot),
      .mem_eng_wdata_beat_i      (mem_eng_wdata_beat),
      .eng_mem_wdata_o           (eng_mem_wdata),
      .eng_evict_snoop_busy_o    (eng_evict_snoop_busy),
      .eng_evict_slot_busy_o     (eng_evict_slot_busy),
      .eng_regs_busy_o           (eng_regs_busy),
      .eng_regs_events_o         (eng_regs_events),
      .eng_regs_protocol_error_o (eng_regs_protocol_error)
  );

  // Eviction path
  bb_home_evict u_evict (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_sync_n),
      .dir_evict_init_done_i      (dir_init_done),
      .cport_reset_i              (cport_reset),
      .cport_evict_hdr_valid_i    (cport_evict_hdr_valid),
      .cport_evict_hdr_i          (cport_evict_hdr),
      .evict_cport_req_credit_o   (evict_cport_req_credit),
      .cport_evict_stage_full_i   (cport_evict_stage_full),
      .evict_cport_stage_taken_o  (evict_cport_stage_taken),
      .evict_cport_stage_drop_o   (evict_cport_stage_drop),
      .evict_cport_dat_valid_o    (evict_cport_dat_valid),
      .evict_cport_dat_o          (evict_cport_dat),
      .cport_evict_dat_ready_i    (cport_evict_dat_ready),
      .evict_pending_valid_o      (evict_pending_valid),
      .evict_pending_line_o       (evict_pending_line),
      .evict_dir_op_valid_o       (evict_dir_op_valid),
      .evict_dir_op_o             (evict_dir_op),
      .dir_evict_op_ready_i       (dir_evict_op_ready),
      .dir_evict_rsp_valid_i      (dir_evict_rsp_valid),
      .dir_evict_rsp_i            (dir_evict_rsp),
      .evict_mem_write_valid_o    (evict_mem_write_valid),
      .evict_mem_write_o          (evict_mem_write),
      .evict_detached_o           (evict_detached),
      .evict_lost_o               (evict_lost),
      .eng_evict_snoop_busy_i     (eng_evict_snoop_busy),
      .eng_evict_slot_busy_i      (eng_evict_slot_busy),
      .eng_evict_slot_end_i       (eng_tbl_slot_done | eng_tbl_slot_retry),
      .evict_scrubbing_o          (evict_scrubbing),
      .evict_regs_events_o        (evict_regs_events),
      .evict_regs_protocol_error_o(evict_regs_protocol_error)
  );

  // Memory port
  bb_home_mem u_mem (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_sync_n),
      .home_mem_ar_valid_o    (home_mem_ar_valid_o),
      .home_mem_ar_o          (home_mem_ar_o),
      .mem_home_ar_ready_i    (mem_home_ar_ready_i),
      .mem_home_r_valid_i     (mem_home_r_valid_i),
      .mem_home_r_i           (mem_home_r_i),
      .home_mem_r_ready_o     (home_mem_r_ready_o),
      .home_mem_aw_valid_o    (home_mem_aw_valid_o),
      .home_mem_aw_o          (home_mem_aw_o),
      .mem_home_aw_ready_i    (mem_home_aw_ready_i),
      .home_mem_w_valid_o     (home_mem_w_valid_o),
      .home_mem_w_o           (home_mem_w_o),
      .mem_home_w_ready_i     (mem_home_w_ready_i),
      .mem_home_b_valid_i     (mem_home_b_valid_i),
      .mem_home_b_i           (mem_home_b_i),
      .home_mem_b_ready_o     (home_mem_b_ready_o),
      .evict_pending_valid_i  (evict_pending_valid),
      .evict_pending_line_i   (evict_pending_line),
      .eng_mem_read_valid_i   (eng_mem_read_valid),
      .eng_mem_read_line_i    (eng_mem_read_line),
      .mem_eng_rdata_valid_o  (mem_eng_rdata_valid),
      .mem_eng_rdata_o        (mem_eng_rdata),
      .evict_mem_write_valid_i(evict_mem_write_valid),
      .evict_mem_write_i      (evict_mem_write),
      .eng_mem_write_valid_i  (eng_mem_write_valid),
      .eng_mem_write_i        (eng_mem_write),
      .mem_cport_stage_done_o (mem_cport_stage_done),
      .mem_cport_stage_beat_o (mem_cport_stage_beat),
      .cport_mem_stage_data_i (cport_mem_stage_data),
      .mem_eng_write_done_o   (mem_eng_write_done),
      .mem_eng_wdata_slot_o   (mem_eng_wdata_slot),
      .mem_eng_wdata_beat_o   (mem_eng_wdata_beat),
      .eng_mem_wdata_i        (eng_mem_wdata),
      .mem_regs_events_o      (mem_regs_events),
      .mem_regs_read_error_o  (mem_regs_read_error),
      .mem_regs_write_error_o (mem_regs_write_error)
  );

  // Registers
  bb_home_regs u_regs (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_sync_n),
      .apb_regs_psel_i            (apb_home_psel_i),
      .apb_regs_penable_i         (apb_home_penable_i),
      .apb_regs_pwrite_i          (apb_home_pwrite_i),
      .apb_regs_paddr_i           (apb_home_paddr_i),
      .apb_regs_pwdata_i          (apb_home_pwdata_i),
      .apb_regs_pstrb_i           (apb_home_pstrb_i),
      .apb_regs_pprot_i           (apb_home_pprot_i),
      .regs_apb_pready_o          (home_apb_pready_o),
      .regs_apb_prdata_o          (home_apb_prdata_o),
      .regs_apb_pslverr_o         (home_apb_pslverr_o),
      .dir_regs_init_done_i       (dir_init_done),
      .cport_regs_link_up_i       (cport_regs_link_up),
      .io_regs_link_up_i          (home_io_link_up_o && !io_reset),
      .evict_regs_detached_i      (evict_detached),
      .evict_regs_scrubbing_i     (evict_scrubbing),
      .dir_regs_lost_count_i      (dir_regs_lost_count),
      .eng_regs_busy_i            (eng_regs_busy),
      .tbl_regs_events_i          (tbl_regs_events),
      .eng_regs_events_i          (eng_regs_events),
      .evict_regs_events_i        (evict_regs_events),
      .mem_regs_events_i          (mem_regs_events),
      .cport_regs_protocol_error_i(cport_regs_protocol_error),
      .io_regs_protocol_error_i   (io_regs_protocol_error),
      .tbl_regs_protocol_error_i  (tbl_regs_protocol_error),
      .eng_regs_protocol_error_i  (eng_regs_protocol_error),
      .evict_regs_protocol_error_i(evict_regs_protocol_error),
      .mem_regs_read_error_i      (mem_regs_read_error),
      .mem_regs_write_error_i     (mem_regs_write_error),
      .regs_irq_o                 (home_irq_o)
  );

endmodule
