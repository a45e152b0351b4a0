// Rename pipeline: skid buffer, R1, R2 and the dispatch register.
module rmr_rename_pipe
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg            = RmrCfgDefault,
    parameter  type         decode_req_t   = logic,
    parameter  type         dispatch_rsp_t = logic,
    parameter  type         event_t        = logic,
    parameter  type         dec_slot_t     = logic,
    parameter  type         log_entry_t    = logic,
    parameter  type         pred_info_t    = logic,
    localparam int unsigned W              = Cfg.Width,
    localparam int unsigned Ports          = 4 * W,
    localparam int unsigned PregBits       = rmr_preg_bits(Cfg),
    localparam int unsigned ArchBits       = rmr_arch_bits(Cfg),
    localparam int unsigned RowBits        = rmr_row_bits(Cfg),
    localparam int unsigned SlotBits       = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits      = rmr_count_bits(Cfg),
    localparam int unsigned SnapBits       = rmr_snap_bits(Cfg),
    localparam int unsigned K              = rmr_share_ports(Cfg),
    localparam int unsigned DistBits       = rmr_dist_bits(Cfg),
    localparam int unsigned RowCountBits   = rmr_row_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        decode_valid_i,
    output logic        decode_ready_o,
    input  decode_req_t decode_req_i,

    output logic          dispatch_valid_o,
    input  logic          dispatch_ready_i,
    output dispatch_rsp_t dispatch_rsp_o,

    output logic                          lookup_o,
    output logic                          lookup_first_o,
    output logic                          lookup_load_o,
    output logic       [  Cfg.PcBits-1:0] lookup_pc_o,
    output logic       [Cfg.HistBits-1:0] lookup_history_o,
    output logic       [     RowBits-1:0] r1_row_o,
    input  logic                          pred_valid_i,
    input  logic                          pred_confident_i,
    input  pred_info_t                    pred_info_i,
    input  logic       [     RowBits-1:0] pred_row_i,
    output logic       [     RowBits-1:0] prod_row_o,
    input  log_entry_t [           W-1:0] prod_entry_i,

    output decode_req_t         load_group_o,  // the group R1 loads, to the decoder
    input  dec_slot_t   [W-1:0] load_dec_i,

    output logic [Ports-1:0]               map_read_fp_o,
    output logic [Ports-1:0][ArchBits-1:0] map_read_arch_o,
    input  logic [Ports-1:0][PregBits-1:0] map_read_preg_i,
    output logic [    W-1:0]               map_write_valid_o,
    output logic [    W-1:0]               map_write_fp_o,
    output logic [    W-1:0][ArchBits-1:0] map_write_arch_o,
    output logic [    W-1:0][PregBits-1:0] map_write_preg_o,

    output logic [K-1:0] share_valid_o,
    output logic [K-1:0] share_fp_o,
    output logic [K-1:0][PregBits-1:0] share_preg_o,
    output logic [K-1:0] share_new_o,
    output logic [K-1:0] share_joined_o,  // names the register of a lower port
    output logic [K-1:0][PregBits-1:0] share_tag_o,
    output logic [K-1:0][CountBits-1:0] share_count_o,
    output logic [K-1:0][W-1:0] share_capture_o,  // [p][r - 1]: rank r is kept by a snapshot
    output logic [K-1:0][W-1:0] share_bypass_o,  // [p][r - 1]: rank r is the bypass
    input logic [K-1:0][W-1:0] share_accept_i,  // [p][r - 1]: rank r is accepted
    input logic [K-1:0] share_full_i,  // new register without a free entry
    output logic share_apply_o,
    input logic trim_i,

    input  logic [        W-1:0][PregBits-1:0] int_window_i,
    input  logic [CountBits-1:0]               int_window_count_i,
    output logic                               pop_o,
    output logic [CountBits-1:0]               int_pops_o,
    output logic [        W-1:0]               int_pop_extra_o,  // thermometer
    output logic [        W-1:0]               int_snap_pops_o,  // thermometer
    input  logic [        W-1:0][PregBits-1:0] fp_window_i,
    input  logic [CountBits-1:0]               fp_window_count_i,
    output logic [CountBits-1:0]               fp_pops_o,
    output logic [        W-1:0]               fp_pop_extra_o,  // thermometer
    output logic [        W-1:0]               fp_snap_pops_o,  // thermometer

    input  logic [Cfg.Snapshots-1:0] snap_free_i,
    output logic                     snap_capture_o,
    output logic [     SnapBits-1:0] snap_capture_id_o,
    output logic [     SlotBits-1:0] snap_capture_slot_o,

    output logic                                         log_alloc_o,
    output logic       [   CountBits-1:0]                log_alloc_len_o,
    output log_entry_t [           W-1:0]                log_alloc_entry_o,
    output pred_info_t                                   log_alloc_pred_o,
    input  logic       [     RowBits-1:0]                tail_row_i,
    input  logic                                         row_avail_i,
    input  logic       [     RowBits-1:0]                commit_row_i,
    input  logic       [   CountBits-1:0]                commit_slot_i,
    input  logic       [ Cfg.RobRows-1:0][CountBits-1:0] row_len_i,
    input  logic       [RowCountBits-1:0]                rows_used_next_i,
    input  logic       [   CountBits-1:0]                commit_slot_next_i,
    input  logic       [ Cfg.RobRows-1:0][CountBits-1:0] row_len_next_i,

    input logic kill_i,
    input logic rec_busy_i,
    input logic rec_busy_next_i,
    input logic walk_cycle_i,
    input logic mismatch_i,
    input logic [CountBits-1:0] train_dropped_i,

    output event_t event_o
);

  localparam int unsigned Operands = 4;  // rs1, rs2, rs3 and the old destination
  localparam int unsigned OldDest = 3;
  localparam bit Sharing = rmr_sharing(Cfg);

  // STAGE TYPES
  typedef struct packed {
    logic                link;      // new register of an older slot of this group
    logic                last;      // new register of the group that left R2 before
    logic [SlotBits-1:0] slot;
    logic [PregBits-1:0] map_preg;
  } operand_sel_t;

  typedef struct packed {
    logic                        valid;
    logic                        rd_valid;
    logic                        rd_fp;
    logic [ArchBits-1:0]         rd;
    logic                        last_writer;
    logic                        alloc_int;
    logic                        alloc_fp;
    logic [SlotBits-1:0]         rank;         // older allocations of the same class
    logic [2:0]                  src_valid;
    logic [2:0]                  src_fp;
    logic                        zero_idiom;
    logic                        move;
    rmr_log_mem_e                mem;          // bypass builds only
    logic                        value_fp;     // class of a store's data or a load's result
    logic [Cfg.PayloadBits-1:0]  payload;
    operand_sel_t [Operands-1:0] operand;
  } stage_slot_t;

  typedef struct packed {
    stage_slot_t [W-1:0]  slot;
    logic [CountBits-1:0] length;
    logic [CountBits-1:0] int_pops;
    logic [CountBits-1:0] fp_pops;
    logic [CountBits-1:0] int_takes;  // the pops if every share were declined
    logic [CountBits-1:0] fp_takes;
    logic                 snap_want;
    logic [SlotBits-1:0]  snap_slot;
  } stage_group_t;

  // Move state, registered only in builds with move elimination
  typedef struct packed {
    logic                       elim;       // destination takes the root register
    logic                       share;      // offered to the buffer
    logic                       source;     // 0 for rs1, 1 for rs2
    logic                       ports;      // its root has no port
    logic [Operands-1:0][W-1:0] chain;      // kept moves the operand passed through
    logic                       on_load;    // root is the load of the group's bypass
    logic [W-1:0]               root_pick;  // root allocated by this slot of the group
    logic [W-1:0]               last_pick;  // root from this slot of the last group
  } move_slot_t;

  typedef struct packed {move_slot_t [W-1:0] slot;} stage_move_t;

  // Share ports, registered only in builds with sharing
  typedef struct packed {
    logic [K-1:0] port;    // one-hot, none for a slot without a share
    logic [W-1:0] rank;    // one-hot, bit r - 1 for rank r among the shares of its root
    logic         first;   // first share of its root
    logic         bypass;  // the bypassed load
  } share_slot_t;

  typedef struct packed {share_slot_t [W-1:0] slot;} stage_share_t;

  // Bypass state, registered only in builds with memory bypass
  typedef struct packed {
    logic                elim;         // the load takes the value register
    logic                share;        // offered to the buffer
    logic [SlotBits-1:0] slot;         // the load
    logic                zero;         // value register p0
    logic                outside;      // producer of an earlier group
    logic                last_value;   // value from the last group's value registers
    operand_sel_t        value;
    logic [DistBits-1:0] distance;
    logic [RowBits-1:0]  prod_row;
    logic [SlotBits-1:0] prod_slot;
    logic                predicted;
    logic                ports;        // dropped because its root has no port
    logic [W-1:0]        pick_last;    // value register selects, one-hot over all sources
    logic [W-1:0]        pick_stored;
    logic [W-1:0]        pick_slot;    // allocated by a slot of the group
    logic                pick_map;
    pred_info_t          pred;
  } stage_byp_t;

  // ACCEPT AND SKID
  logic         decode_ready_q;
  logic         accept;
  logic         skid_valid_q;
  logic         skid_valid_d;
  decode_req_t  skid_q;
  logic         r1_valid_q;
  logic         r1_valid_d;
  logic         r1_load;
  logic         r1_open;  // R1 is empty or advances
  logic         r1_advance;
  decode_req_t  r1_q;
  decode_req_t  incoming;  // the group R1 loads
  dec_slot_t    [W-1:0] r1_dec_q;
  dec_slot_t    [W-1:0] r1_dec;
  stage_group_t r1_result;
  logic         r2_valid_q;
  logic         r2_complete;
  stage_group_t r2_q;

  assign accept       = decode_valid_i & decode_ready_q;
  assign r1_advance   = r1_valid_q & (~r2_valid_q | r2_complete) & ~rec_busy_i;
  assign r1_open      = ~r1_valid_q | r1_advance;

  // Ready is only given with an empty skid buffer, so an accepted group
  // never meets a full one.
  assign skid_valid_d = ~kill_i & ~r1_open & (skid_valid_q | accept);
  assign r1_load      = r1_open & (skid_valid_q | accept);
  assign r1_valid_d   = ~kill_i & (r1_load | ~r1_open);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_ready_q <= 1'b0;
      skid_valid_q   <= 1'b0;
      r1_valid_q     <= 1'b0;
    end else begin
      decode_ready_q <= ~rec_busy_next_i & ~skid_valid_d;
      skid_valid_q   <= skid_valid_d;
      r1_valid_q     <= r1_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept & ~r1_open) begin
      skid_q <= decode_req_i;
    end
    if (r1_load) begin
      r1_q     <= incoming;
      r1_dec_q <= load_dec_i;
    end
  end

  assign incoming = skid_valid_q ? skid_q : decode_req_i;

  assign decode_ready_o = decode_ready_q;


  // DECODE
  // The group is decoded as R1 loads it and the decode is registered, so
  // R1's chains start from flops. The decode is qualified by the valid bits
  // of the slots and of R1.
  assign load_group_o = incoming;

  always_comb begin
    r1_dec = r1_dec_q;
    for (int i = 0; i < W; i++) begin
      r1_dec[i].valid = r1_valid_q & r1_dec_q[i].valid;
    end
  end

  // R1
  logic [W-1:0][PregBits-1:0] last_preg_q;  // final registers of the group that left R2
  stage_move_t r1_move;
  stage_share_t r1_share;
  stage_share_t r2_share_q;
  stage_move_t r2_move_q;
  stage_byp_t r1_byp;
  stage_byp_t r2_byp_q;
  logic [W-1:0] r1_bypass;
  logic r1_take;  // the bypass is made, in whichever slot
  logic [W-1:0] r2_zero;  // p0 results of R2 that its move state does not show
  logic [W-1:0] value_zero_early;  // value registers of R2 that are p0, from registered state
  logic [W-1:0] value_link;
  logic [W-1:0] value_last;
  logic [W-1:0][SlotBits-1:0] value_slot;
  logic [W-1:0][PregBits-1:0] value_map_preg;
  logic [W-1:0] value_zero;
  logic [W-1:0] r1_predicted;
  logic bypass_fits;
  logic r2_in_flight;
  logic r2_flight_fail;
  logic [W-1:0][PregBits-1:0] store_data;  // rs2 of each slot of R2
  logic [W-1:0][PregBits-1:0] dest_preg;  // final register of the destination
  logic [W-1:0] byp_here;  // the bypass made in R1, one-hot
  logic [W-1:0] byp_here_decoded;  // the same, decoded from the bypass state
  logic [W-1:0] r2_here;
  logic [W-1:0] r2_through;
  logic [PregBits-1:0] value_outside;  // value register not allocated in the group
  logic [PregBits-1:0] value_final;
  logic byp_zero;  // value register p0

  function automatic logic [RowBits-1:0] next_row(logic [RowBits-1:0] row);
    return (row == RowBits'(Cfg.RobRows - 1)) ? '0 : row + 1'b1;
  endfunction

  // R1 advances only with R2 completing or empty, so its group takes the
  // row after R2's or the tail.
  assign r1_row_o   = r2_valid_q ? next_row(tail_row_i) : tail_row_i;
  assign prod_row_o = pred_row_i;

  rmr_rename_r1 #(
      .Cfg          (Cfg),
      .decode_req_t (decode_req_t),
      .dec_slot_t   (dec_slot_t),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_share_t(stage_share_t)
  ) u_r1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .group_i         (r1_q),
      .dec_i           (r1_dec),
      .map_read_fp_o   (map_read_fp_o),
      .map_read_arch_o (map_read_arch_o),
      .map_read_preg_i (map_read_preg_i),
      .r2_valid_i      (r2_valid_q),
      .r2_group_i      (r2_q),
      .r2_move_i       (r2_move_q),
      .r2_zero_i       (r2_zero),
      .value_link_o    (value_link),
      .value_last_o    (value_last),
      .value_slot_o    (value_slot),
      .value_map_preg_o(value_map_preg),
      .value_zero_o    (value_zero),
      .bypass_fits_o   (bypass_fits),
      .predicted_i     (r1_predicted),
      .bypass_i        (r1_bypass),
      .bypass_take_i   (r1_take),
      .load_slot_i     (r1_byp.slot),
      .group_o         (r1_result),
      .move_o          (r1_move),
      .share_o         (r1_share)
  );

  if (Cfg.MemByp) begin : gen_bypass
    rmr_rename_bypass #(
        .Cfg          (Cfg),
        .decode_req_t (decode_req_t),
        .dec_slot_t   (dec_slot_t),
        .stage_group_t(stage_group_t),
        .stage_byp_t  (stage_byp_t),
        .log_entry_t  (log_entry_t),
        .pred_info_t  (pred_info_t)
    ) u_bypass (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .incoming_i        (incoming),
        .r1_load_i         (r1_load),
        .kill_i            (kill_i),
        .mismatch_i        (mismatch_i),
        .lookup_o          (lookup_o),
        .lookup_first_o    (lookup_first_o),
        .lookup_load_o     (lookup_load_o),
        .lookup_pc_o       (lookup_pc_o),
        .lookup_history_o  (lookup_history_o),
        .dec_i             (r1_dec),
        .value_link_i      (value_link),
        .value_last_i      (value_last),
        .value_slot_i      (value_slot),
        .value_map_preg_i  (value_map_preg),
        .value_zero_i      (value_zero),
        .fits_i            (bypass_fits),
        .r2_valid_i        (r2_valid_q),
        .r2_group_i        (r2_q),
        .pred_valid_i      (pred_valid_i),
        .pred_confident_i  (pred_confident_i),
        .pred_info_i       (pred_info_i),
        .pred_row_i        (pred_row_i),
        .prod_entry_i      (prod_entry_i),
        .r1_row_i          (r1_row_o),
        .row_avail_i       (row_avail_i),
        .commit_row_i      (commit_row_i),
        .commit_slot_i     (commit_slot_i),
        .row_len_i         (row_len_i),
        .byp_o             (r1_byp),
        .predicted_o       (r1_predicted),
        .bypass_o          (r1_bypass),
        .take_o            (r1_take),
        .r2_byp_i          (r2_byp_q),
        .r1_advance_i      (r1_advance),
        .rows_used_next_i  (rows_used_next_i),
        .commit_slot_next_i(commit_slot_next_i),
        .row_len_next_i    (row_len_next_i),
        .r2_row_i          (tail_row_i),
        .r2_complete_i     (r2_complete),
        .last_preg_i       (last_preg_q),
        .store_data_i      (store_data),
        .dest_preg_i       (dest_preg),
        .value_zero_early_i(value_zero_early),
        .r2_in_flight_o    (r2_in_flight),
        .r2_flight_fail_o  (r2_flight_fail),
        .value_outside_o   (value_outside),
        .byp_here_o        (byp_here_decoded),
        .byp_zero_o        (byp_zero)
    );
  end else begin : gen_no_bypass
    assign lookup_o         = 1'b0;
    assign lookup_first_o   = 1'b0;
    assign lookup_load_o    = 1'b0;
    assign lookup_pc_o      = '0;
    assign lookup_history_o = '0;
    assign r1_byp           = '0;
    assign r1_bypass        = '0;
    assign r1_take          = 1'b0;
    assign r1_predicted     = '0;
    assign r2_in_flight     = 1'b1;
    assign r2_flight_fail   = 1'b0;
    assign value_outside    = '0;
    assign byp_here_decoded = '0;
    assign byp_zero         = 1'b0;

    logic unused_bypass;
    assign unused_bypass = ^{pred_valid_i, pred_confident_i, pred_info_i, prod_entry_i, value_link,
                             value_last, value_slot, value_map_preg, value_zero, bypass_fits, commit_row_i, commit_slot_i, row_len_i, mismatch_i,
                             store_data, value_final, rows_used_next_i, value_zero_early,
                             commit_slot_next_i, row_len_next_i};
  end

  // R2 COMPLETION
  // The stall counts every share that may be declined, so a decline never
  // holds the group and the completion stays off the buffer.
  logic int_short;
  logic fp_short;
  logic dispatch_blocked;

  // A recovery accepted in this cycle does not hold R2 back, because the
  // restore or walk undoes its row, pops and map writes.
  assign int_short   = r2_q.int_takes > int_window_count_i;
  assign fp_short    = r2_q.fp_takes > fp_window_count_i;
  assign r2_complete = r2_valid_q & ~int_short & ~fp_short & row_avail_i & ~dispatch_blocked;

  // R2 REGISTER
  logic r2_valid_d;

  assign r2_valid_d = ~kill_i & (r1_advance | (r2_valid_q & ~r2_complete));

  // The base pop counts steer the free lists, so they are reset like the valid bit. The rest of
  // the register holds data that every reader qualifies by the valid bit or the completion.
  logic [CountBits-1:0] r2_int_pops_q;
  logic [CountBits-1:0] r2_fp_pops_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q    <= 1'b0;
      r2_int_pops_q <= '0;
      r2_fp_pops_q  <= '0;
    end else begin
      r2_valid_q <= r2_valid_d;
      if (r1_advance) begin
        r2_int_pops_q <= r1_result.int_pops;
        r2_fp_pops_q  <= r1_result.fp_pops;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_advance) begin
      r2_q <= r1_result;
    end
  end

  logic unused_pops;
  assign unused_pops = ^{r2_q.int_pops, r2_q.fp_pops};

  // MOVE, BYPASS AND SHARE STATE OF R2
  rmr_rename_r2_state #(
      .Cfg          (Cfg),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_byp_t  (stage_byp_t),
      .stage_share_t(stage_share_t)
  ) u_r2_state (
      .clk_i        (clk_i),
      .r1_advance_i (r1_advance),
      .r1_result_i  (r1_result),
      .r1_move_i    (r1_move),
      .r1_byp_i     (r1_byp),
      .r1_share_i   (r1_share),
      .r2_move_o    (r2_move_q),
      .r2_here_o    (r2_here),
      .r2_through_o (r2_through),
      .r2_byp_o     (r2_byp_q),
      .r2_share_o   (r2_share_q)
  );

  // SHARE OFFERS
  // A bypass whose producer left flight is no offer, and neither is a move
  // through it. Both are renamed as ordinary µops when the group completes.
  logic [W-1:0] through;  // eliminated moves whose root is the bypassed load
  logic [W-1:0] share_made;  // shares that the group offers
  logic flight_fail;
  logic [W-1:0] flight_declined;
  logic [W-1:0] allocated;  // takes a register without a decline
  logic [W-1:0] takes;  // ordinary µops in the final outcome
  logic [W-1:0][PregBits-1:0] alloc_final;  // the register each slot takes after declines
  logic [W-1:0] share_slot_new;  // the share names a register its group allocates
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_preg;

  assign flight_fail = Cfg.MemByp & r2_flight_fail;
  assign flight_declined = {W{flight_fail}} & (byp_here | through);

  assign byp_here = r2_here;
  assign through  = r2_through;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic source_link;
      source_link = r2_move_q.slot[i].source ? r2_q.slot[i].operand[1].link
                                             : r2_q.slot[i].operand[0].link;
      share_made[i] = 1'b0;
      share_slot_new[i] = 1'b0;
      if (Cfg.MovElim) begin
        share_made[i] = r2_move_q.slot[i].share & ~(through[i] & byp_zero);
        share_slot_new[i] = through[i] ? r2_byp_q.value.link : source_link;
      end
      if (Cfg.MemByp && byp_here[i]) begin
        share_made[i] = r2_byp_q.share & ~byp_zero;
        share_slot_new[i] = r2_byp_q.value.link;
      end
      share_made[i] &= r2_valid_q & ~flight_declined[i];
    end
  end

  logic [W-1:0] value_share;  // the bypassed load or a move through it
  logic [W-1:0] declined_buffer;
  logic [W-1:0] declined_saturated;
  logic [W-1:0] declined_full;
  logic [W-1:0] accepted;
  logic [W-1:0] declined;  // renamed as ordinary µops in this cycle

  assign value_share = byp_here | through;

  rmr_rename_share_ports #(
      .Cfg          (Cfg),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_byp_t  (stage_byp_t),
      .stage_share_t(stage_share_t)
  ) u_share_ports (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .group_i             (r2_q),
      .move_i              (r2_move_q),
      .byp_i               (r2_byp_q),
      .share_i             (r2_share_q),
      .share_made_i        (share_made),
      .share_slot_new_i    (share_slot_new),
      .value_share_i       (value_share),
      .value_outside_i     (value_outside),
      .last_preg_i         (last_preg_q),
      .alloc_final_i       (alloc_final),
      .share_valid_o       (share_valid_o),
      .share_joined_o      (share_joined_o),
      .share_fp_o          (share_fp_o),
      .share_preg_o        (share_preg_o),
      .share_new_o         (share_new_o),
      .share_tag_o         (share_tag_o),
      .share_count_o       (share_count_o),
      .share_capture_o     (share_capture_o),
      .share_bypass_o      (share_bypass_o),
      .share_accept_i      (share_accept_i),
      .share_full_i        (share_full_i),
      .declined_buffer_o   (declined_buffer),
      .declined_full_o     (declined_full),
      .declined_saturated_o(declined_saturated)
  );

  assign declined      = declined_buffer | flight_declined;
  assign accepted      = share_made & ~declined_buffer;
  assign share_apply_o = Sharing & r2_complete;

  // R2 ASSIGNMENT
  rmr_rename_r2 #(
      .Cfg          (Cfg),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_byp_t  (stage_byp_t),
      .operand_sel_t(operand_sel_t)
  ) u_r2 (
      .group_i        (r2_q),
      .move_i         (r2_move_q),
      .byp_i          (r2_byp_q),
      .int_window_i   (int_window_i),
      .fp_window_i    (fp_window_i),
      .last_preg_i    (last_preg_q),
      .byp_here_i     (byp_here),
      .value_outside_i(value_outside),
      .allocated_o    (allocated),
      .declined_i     (declined),
      .takes_o        (takes),
      .value_final_o  (value_final),
      .operand_preg_o (operand_preg),
      .dest_preg_o    (dest_preg),
      .alloc_final_o  (alloc_final)
  );

  always_comb begin
    for (int i = 0; i < W; i++) begin
      store_data[i] = operand_preg[i][1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_complete) begin
      last_preg_q <= dest_preg;
    end
  end

  // P0 results that R1 cannot see in the move state
  assign r2_zero = {W{byp_zero & ~flight_fail}} & (byp_here | through);

  // P0 VALUES OF R2
  // The value register of a slot is a store's data or any other slot's
  // destination. No share names p0, so a decline never turns a register into
  // p0 or p0 into a register, and whether the value is p0 follows from
  // registered state. R1 reads it for a bypass from this group without
  // waiting for the assignment.
  logic [W-1:0] dest_zero;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      dest_zero[i] = ~r2_q.slot[i].rd_valid | r2_q.slot[i].zero_idiom | r2_zero[i]
                   | (r2_move_q.slot[i].elim & ~r2_move_q.slot[i].share);
    end
    for (int i = 0; i < W; i++) begin
      operand_sel_t data;
      logic         data_zero;
      data      = r2_q.slot[i].operand[1];
      data_zero = data.map_preg == '0;
      for (int k = 0; k < W; k++) begin
        if (data.link && data.slot == SlotBits'(k)) begin
          data_zero = dest_zero[k];
        end
        if (data.last && data.slot == SlotBits'(k)) begin
          data_zero = last_preg_q[k] == '0;
        end
      end
      value_zero_early[i] = ~r2_q.slot[i].value_fp
                          & (r2_q.slot[i].mem inside {RmrLogMemStore, RmrLogMemStoreOther}
                             ? data_zero : dest_zero[i]);
    end
  end

  // MAP WRITES AND POPS
  always_comb begin
    for (int i = 0; i < W; i++) begin
      map_write_valid_o[i] = r2_complete & r2_q.slot[i].rd_valid;
      map_write_fp_o[i]    = r2_q.slot[i].rd_fp;
      map_write_arch_o[i]  = r2_q.slot[i].rd;
      map_write_preg_o[i]  = dest_preg[i];
    end
  end

  // POPS
  // The declines settle late, so the extra pops and the snapshot pops leave
  // as thermometers (bit k for more than k pops) from a sort of the slots.
  logic [W-1:0] fp_slot;
  logic [W-1:0] to_branch;  // slots up to the snapshot's branch
  logic [W-1:0] int_extra;  // declined shares of each class
  logic [W-1:0] fp_extra;
  logic [W-1:0] int_snap_takes;  // registers taken up to the branch
  logic [W-1:0] fp_snap_takes;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      fp_slot[i]   = r2_q.slot[i].rd_fp;
      to_branch[i] = SlotBits'(i) <= r2_q.snap_slot;
    end
  end

  assign pop_o           = r2_complete;
  assign int_pops_o      = r2_int_pops_q;
  assign fp_pops_o       = r2_fp_pops_q;
  assign int_extra       = declined & ~fp_slot;
  assign fp_extra        = declined & fp_slot;
  assign int_pop_extra_o = W'(rmr_sort_ones(RmrSortBits'(int_extra), W));
  assign fp_pop_extra_o  = W'(rmr_sort_ones(RmrSortBits'(fp_extra), W));

  // LOG ROW
  assign log_alloc_o     = r2_complete;
  assign log_alloc_len_o = r2_q.length;

  always_comb begin
    log_alloc_entry_o = '0;
    for (int i = 0; i < W; i++) begin
      if (r2_q.slot[i].rd_valid) begin
        log_alloc_entry_o[i].rd_valid = 1'b1;
        log_alloc_entry_o[i].rd_fp    = r2_q.slot[i].rd_fp;
        log_alloc_entry_o[i].rd       = r2_q.slot[i].rd;
        log_alloc_entry_o[i].alloc    = takes[i];
        log_alloc_entry_o[i].share    = accepted[i];
        log_alloc_entry_o[i].new_preg = dest_preg[i];
        log_alloc_entry_o[i].old_preg = operand_preg[i][OldDest];
      end

      // A store keeps its data register where a destination would go
      if (Cfg.MemByp) begin
        log_alloc_entry_o[i].mem = r2_q.slot[i].mem;
        if (r2_q.slot[i].mem inside {RmrLogMemStore, RmrLogMemStoreOther}) begin
          log_alloc_entry_o[i].rd_fp    = r2_q.slot[i].value_fp;
          log_alloc_entry_o[i].new_preg = operand_preg[i][1];
        end
      end
    end
  end

  assign log_alloc_pred_o = r2_byp_q.pred;

  // SNAPSHOT CAPTURE
  logic                snap_any_free;
  logic [SnapBits-1:0] snap_free_id;

  always_comb begin
    snap_free_id = '0;
    for (int s = Cfg.Snapshots - 1; s >= 0; s--) begin
      if (snap_free_i[s]) begin
        snap_free_id = SnapBits'(s);
      end
    end
  end

  assign snap_any_free       = |snap_free_i;
  assign snap_capture_o      = r2_complete & r2_q.snap_want & snap_any_free;
  assign snap_capture_id_o   = snap_free_id;
  assign snap_capture_slot_o = r2_q.snap_slot;

  // Pops up to the branch, declined shares included
  assign int_snap_takes      = takes & ~fp_slot & to_branch;
  assign fp_snap_takes       = takes & fp_slot & to_branch;
  assign int_snap_pops_o     = W'(rmr_sort_ones(RmrSortBits'(int_snap_takes), W));
  assign fp_snap_pops_o      = W'(rmr_sort_ones(RmrSortBits'(fp_snap_takes), W));

  // FINAL OUTCOME
  logic [W-1:0] elim_final;
  logic [W-1:0] byp_final;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      elim_final[i] = r2_move_q.slot[i].elim & ~declined[i];
    end
  end

  assign byp_final = byp_here & ~declined;

  // DISPATCH REGISTER
  rmr_rename_dispatch #(
      .Cfg           (Cfg),
      .dispatch_rsp_t(dispatch_rsp_t),
      .stage_group_t (stage_group_t)
  ) u_dispatch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_o(dispatch_valid_o),
      .dispatch_ready_i(dispatch_ready_i),
      .dispatch_rsp_o  (dispatch_rsp_o),
      .blocked_o       (dispatch_blocked),
      .kill_i          (kill_i),
      .r2_complete_i   (r2_complete),
      .r2_row_i        (tail_row_i),
      .r2_group_i      (r2_q),
      .move_elim_i     (elim_final),
      .byp_load_i      (byp_final),
      .dest_preg_i     (dest_preg),
      .operand_preg_i  (operand_preg),
      .snap_capture_i  (snap_capture_o),
      .snap_id_i       (snap_free_id)
  );

  // EVENTS
  logic [W-1:0] ports_cut;  // moves whose root got no port in R1

  always_comb begin
    for (int i = 0; i < W; i++) begin
      ports_cut[i] = Cfg.MovElim & r2_valid_q & r2_move_q.slot[i].ports;
    end
  end

  rmr_rename_events #(
      .Cfg          (Cfg),
      .event_t      (event_t),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_byp_t  (stage_byp_t)
  ) u_events (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .r2_valid_i         (r2_valid_q),
      .r2_complete_i      (r2_complete),
      .r2_group_i         (r2_q),
      .r2_move_i          (r2_move_q),
      .r2_byp_i           (r2_byp_q),
      .move_elim_i        (elim_final),
      .byp_made_i         (|byp_final),
      .decline_saturated_i(declined_saturated),
      .decline_full_i     (declined_full),
      .decline_ports_i    (ports_cut),
      .trim_i             (trim_i),
      .snap_capture_i     (snap_capture_o),
      .snap_any_free_i    (snap_any_free),
      .int_short_i        (int_short),
      .fp_short_i         (fp_short),
      .row_avail_i        (row_avail_i),
      .dispatch_blocked_i (dispatch_blocked),
      .rec_busy_i         (rec_busy_i),
      .walk_cycle_i       (walk_cycle_i),
      .mismatch_i         (mismatch_i),
      .train_dropped_i    (train_dropped_i),
      .event_o            (event_o)
  );

  // ASSERTIONS
  a_handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {decode_ready_o, dispatch_valid_o, log_alloc_o, snap_capture_o}
  ))
  else $error("handshake output unknown");

  a_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {map_write_valid_o, int_pops_o, fp_pops_o}
  ))
  else $error("control output unknown");

  a_decode_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decode_valid_i |-> decode_req_i.slot[0].valid)
  else $error("decode group without slot 0");

  a_skid_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !skid_valid_q)
  else $error("decode accepted into a full skid buffer");

  a_pops_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pop_o || (32'(int_pops_o) + $countones(int_pop_extra_o) <= 32'(int_window_count_i)
               && 32'(fp_pops_o) + $countones(fp_pop_extra_o) <= 32'(fp_window_count_i)))
  else $error("pops beyond the free-list window");

  logic [W-1:0] r2_move_elim;
  logic [W-1:0] r2_move_on_load;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      r2_move_elim[i]    = r2_move_q.slot[i].elim;
      r2_move_on_load[i] = r2_move_q.slot[i].on_load;
    end
  end

  a_flight_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flight_fail == (Cfg.MemByp & r2_valid_q & r2_byp_q.elim & r2_byp_q.outside & ~r2_in_flight))
  else $error("registered flight failure differs from the flight test");

  a_bypass_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r2_valid_q |-> byp_here == byp_here_decoded
    && through == ({W{Cfg.MovElim & Cfg.MemByp & r2_byp_q.elim}} & r2_move_elim & r2_move_on_load))
  else $error("registered slots of the bypass differ from its state");

  a_extra_pops_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r2_valid_q |-> int_pop_extra_o == W'((1 << $countones(declined & ~fp_slot)) - 1)
    && fp_pop_extra_o == W'((1 << $countones(declined & fp_slot)) - 1)
    && int_snap_pops_o == W'((1 << $countones(takes & ~fp_slot & to_branch)) - 1)
    && fp_snap_pops_o == W'((1 << $countones(takes & fp_slot & to_branch)) - 1))
  else $error("extra or snapshot pops differ from their slots");

  a_takes_cover_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r2_valid_q |-> 32'(int_pops_o) + $countones(int_pop_extra_o) <= 32'(r2_q.int_takes)
                   && 32'(fp_pops_o) + $countones(fp_pop_extra_o) <= 32'(r2_q.fp_takes))
  else $error("declines take more registers than the stall counted");

  a_capture_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snap_capture_o |-> snap_free_i[snap_capture_id_o])
  else $error("snapshot captured into a busy id");

  a_empty_in_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_busy_i |-> !skid_valid_q && !r1_valid_q && !r2_valid_q && !dispatch_valid_o)
  else $error("pipeline holds a group during a recovery");

  a_no_ready_in_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_busy_i |-> !decode_ready_o)
  else $error("decode ready during a recovery");

  a_kill_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_i |=> !skid_valid_q && !r1_valid_q && !r2_valid_q && !dispatch_valid_o)
  else $error("pipeline not emptied by a recovery");

  for (genvar i = 0; i < W; i++) begin : gen_slot_checks
    if (i > 0) begin : gen_prefix
      a_decode_prefix :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        decode_valid_i && decode_req_i.slot[i].valid |-> decode_req_i.slot[i-1].valid)
      else $error("decode slot valids are not a prefix");
    end

    for (genvar k = 0; k < i; k++) begin : gen_pair
      a_last_writer_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_valid_q && r2_q.slot[i].rd_valid && r2_q.slot[k].rd_valid
        && r2_q.slot[i].rd_fp == r2_q.slot[k].rd_fp && r2_q.slot[i].rd == r2_q.slot[k].rd
        |-> !r2_q.slot[k].last_writer)
      else $error("older slot marked as the last writer");
    end

    a_no_p0_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && takes[i] && !r2_q.slot[i].rd_fp |-> dest_preg[i] != '0)
    else $error("p0 allocated");

    a_declined_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && declined[i] |-> r2_q.slot[i].rd_valid && !allocated[i])
    else $error("declined slot without a destination, or with a register already");

    for (genvar j = 0; j < Operands; j++) begin : gen_operand
      if (i == 0) begin : gen_first
        a_no_link_slot0 :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          r2_valid_q |-> !r2_q.slot[i].operand[j].link)
        else $error("in-group link in slot 0");
      end else begin : gen_later
        a_link_older_writer :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          r2_valid_q && r2_q.slot[i].operand[j].link
          |-> r2_q.slot[i].operand[j].slot < SlotBits'(i)
              && r2_q.slot[r2_q.slot[i].operand[j].slot].rd_valid)
        else $error("in-group link to no older writer");
      end
    end
  end

  // Move elimination
  if (Cfg.MovElim) begin : gen_move_checks
    logic [W-1:0]               kept;
    logic [W-1:1][SlotBits-1:0] share_root_slot;

    always_comb begin
      for (int i = 0; i < W; i++) begin
        kept[i] = r2_move_q.slot[i].elim;
      end
      for (int i = 1; i < W; i++) begin
        share_root_slot[i] = r2_move_q.slot[i].source ? r2_q.slot[i].operand[1].slot
                                                      : r2_q.slot[i].operand[0].slot;
      end
    end

    for (genvar i = 0; i < W; i++) begin : gen_move_slot
      a_share_from_candidate :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_made[i] |-> (r2_q.slot[i].move && r2_move_q.slot[i].elim) || byp_here[i])
      else $error("share request from a slot that is no kept move or bypass");

      a_elim_no_pop :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_valid_q && r2_move_q.slot[i].elim
        |-> r2_q.slot[i].move && !r2_q.slot[i].alloc_int && !r2_q.slot[i].alloc_fp)
      else $error("eliminated move takes a register");

      a_unshared_elim_p0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_complete && elim_final[i] && !r2_move_q.slot[i].share
        |-> !r2_q.slot[i].rd_fp && dest_preg[i] == '0)
      else $error("eliminated move without a share and a root other than p0");

      if (i == 0) begin : gen_first
        a_no_new_share_slot0 :
        assert property (@(posedge clk_i) disable iff (!rst_ni) share_made[i] |-> !share_slot_new[i])
        else $error("new-register share in slot 0");
      end else begin : gen_later
        a_new_share_in_group :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          share_made[i] && share_slot_new[i] && !byp_here[i] && !through[i]
          |-> share_root_slot[i] < SlotBits'(i)
              && (r2_q.slot[share_root_slot[i]].alloc_int || r2_q.slot[share_root_slot[i]].alloc_fp))
        else $error("new-register share of a slot that takes no register");
      end

      for (genvar j = 0; j < Operands; j++) begin : gen_move_operand
        // The buffer declines a suffix of the requests of one register, so
        // a chain meets a decline at its first hop.
        a_chain_decline_first_hop :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          (r2_move_q.slot[i].chain[j] & declined) != '0
          |-> (r2_move_q.slot[i].chain[j] & declined) > (r2_move_q.slot[i].chain[j] & ~declined))
        else $error("chain passes a declined move behind a kept one");

        a_chain_kept_older_moves :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          r2_valid_q |-> (r2_move_q.slot[i].chain[j] & ~kept) == '0
                         && r2_move_q.slot[i].chain[j][W-1:i] == '0)
        else $error("chain names a slot that is no older kept move");
      end
    end
  end

  // Sharing
  if (Sharing) begin : gen_share_checks
    // A kept move reads its root, which holds only with no decline on its
    // chain. The buffer declines a suffix of the shares of one register.
    for (genvar i = 0; i < W; i++) begin : gen_kept_source
      a_kept_source_not_declined :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_valid_q && r2_move_q.slot[i].elim && !declined[i]
        |-> (r2_move_q.slot[i].chain[r2_move_q.slot[i].source] & declined) == '0)
      else $error("kept move behind a declined move of its chain");
    end

    a_declined_load_takes_moves :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && (byp_here & declined) != '0 |-> (through & ~declined) == '0)
    else $error("move through a declined bypass kept");

    for (genvar i = 0; i < W; i++) begin : gen_share_slot
      a_share_has_port :
      assert property (@(posedge clk_i) disable iff (!rst_ni) share_made[i] |-> $onehot(
          r2_share_q.slot[i].port
      ))
      else $error("share of slot %0d has no port", i);
    end
  end else begin : gen_no_share_checks
    a_no_sharing :
    assert property (@(posedge clk_i) disable iff (!rst_ni) share_valid_o == '0 && !share_apply_o)
    else $error("share request in a build without sharing");
  end

  // Memory bypass
  if (Cfg.MemByp) begin : gen_byp_checks
    logic [W-1:0] eligible;
    logic [W-1:0] alloc_any;

    always_comb begin
      for (int i = 0; i < W; i++) begin
        alloc_any[i] = r2_q.slot[i].alloc_int | r2_q.slot[i].alloc_fp;
        eligible[i]  = r2_q.slot[i].valid && r2_q.slot[i].mem == RmrLogMemLoad;
      end
    end

    a_byp_load_eligible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && r2_byp_q.elim |-> (eligible & byp_here) != '0
                                      && (eligible & (byp_here - 1'b1)) == '0)
    else $error("bypass of a slot that is not the oldest eligible load");

    a_byp_predicted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && r2_byp_q.elim |-> r2_byp_q.predicted && !r2_byp_q.pred.mismatch)
    else $error("bypass without a confident prediction, or after a mismatch");

    a_byp_no_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && r2_byp_q.elim
      |-> (byp_here & alloc_any) == '0)
    else $error("bypassed load takes a register");

    a_byp_value_same_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && byp_final != '0 && !r2_byp_q.outside
      |-> r2_byp_q.prod_slot < r2_byp_q.slot
          && r2_q.slot[r2_byp_q.prod_slot].mem == RmrLogMemStore
          && value_final == operand_preg[r2_byp_q.prod_slot][1])
    else $error("bypass value is not the data register of an older store of the group");

    // The dispatch register still holds the last group, so the value is
    // checked against its rs2 for a store and its rd for a load.
    logic [W-1:0] last_store_q;

    always_ff @(posedge clk_i) begin
      if (r2_complete) begin
        for (int i = 0; i < W; i++) begin
          last_store_q[i] <= r2_q.slot[i].mem == RmrLogMemStore;
        end
      end
    end

    a_byp_value_last_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && byp_final != '0 && r2_byp_q.last_value
      |-> value_final == (last_store_q[r2_byp_q.prod_slot]
                         ? dispatch_rsp_o.slot[r2_byp_q.prod_slot].rs2.preg
                         : dispatch_rsp_o.slot[r2_byp_q.prod_slot].rd.preg))
    else $error("bypass value is not the value register of the producer in the last group");

    a_byp_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && byp_final != '0 && r2_byp_q.outside |-> r2_in_flight)
    else $error("bypass completed with a producer out of flight");

    a_byp_flight_not_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      flight_fail |-> (share_made & (byp_here | through)) == '0)
    else $error("bypass offered with a producer out of flight");
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_port_checks
    a_x0_reads_p0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r1_valid_q && !map_read_fp_o[p] && map_read_arch_o[p] == '0 |-> map_read_preg_i[p] == '0)
    else $error("integer x0 does not read p0");
  end

endmodule
