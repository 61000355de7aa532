// Load/store pipeline types

package bb_lsu_pkg;

  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  // One op as it moves from S0 to S1
  typedef struct packed {
    pipe_src_e       src;
    access_t access;
    mshr_op_e        mop;
    mshr_id_t        mshr_id;
    way_t            way;
    tag_t            tag;
    moesi_e          state;
    snp_msg_e        snp_msg;
    logic            way_known;
    logic            bad_strb;
    logic            phased;
    logic            writer;
    logic            pred_read;
    way_t            pred_way;
  } pipe_op_t;

  // Where an S1 response takes its data from
  typedef enum logic [1:0] {
    RSP_BANK  = 2'd0,
    RSP_SB    = 2'd1,
    RSP_CONST = 2'd2
  } rsp_src_e;

  // S1 decisions carried out in S2
  typedef struct packed {
    logic      state_wr;
    moesi_e    state;
    logic      utag_wr;
    utag_t     utag;
    logic      plru_touch;
    way_t      way;
    set_t      set;
    logic      vb_alloc;
    vb_alloc_t vb;
    logic      rsp;
    logic      rsp_sb;
    logic      lr_set;
    logic      sc_done;
    logic      amo;
  } s2_ctl_t;

  // Byte-lane overlay of one dword onto another
  function automatic data_t merge_bytes(data_t base, data_t over, strb_t strb);
    data_t merged;
    for (int unsigned i = 0; i < STRB_W; i++) begin
      merged[8*i+:8] = strb[i] ? over[8*i+:8] : base[8*i+:8];
    end
    return merged;
  endfunction

  // Strobes an AMO, LR or SC may carry
  function automatic logic atomic_strb_ok(strb_t strb);
    return (strb == 8'h0F) || (strb == 8'hF0) || (strb == 8'hFF);
  endfunction

  function automatic logic op_is_atomic(core_op_e op);
    return (op == OP_LR) || (op == OP_SC) || (op == OP_AMO) || (op == OP_FENCE);
  endfunction

endpackage
