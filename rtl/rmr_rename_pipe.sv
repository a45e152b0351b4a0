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
    localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg),
    localparam int unsigned DistBits       = rmr_dist_bits(Cfg)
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

    output decode_req_t         r1_group_o,
    input  dec_slot_t   [W-1:0] r1_dec_i,

    output logic [Ports-1:0]               map_read_fp_o,
    output logic [Ports-1:0][ArchBits-1:0] map_read_arch_o,
    input  logic [Ports-1:0][PregBits-1:0] map_read_preg_i,
    input  logic [Ports-1:0]               map_read_hint_i,
    output logic [    W-1:0]               map_write_valid_o,
    output logic [    W-1:0]               map_write_fp_o,
    output logic [    W-1:0][ArchBits-1:0] map_write_arch_o,
    output logic [    W-1:0][PregBits-1:0] map_write_preg_o,
    output logic [    W-1:0]               hint_set_valid_o,
    output logic [    W-1:0]               hint_set_fp_o,
    output logic [    W-1:0][ArchBits-1:0] hint_set_arch_o,

    output logic [             W-1:0]               share_valid_o,
    output logic [             W-1:0]               share_fp_o,
    output logic [             W-1:0][PregBits-1:0] share_preg_o,
    output logic [             W-1:0]               share_new_o,
    output logic [             W-1:0]               share_bypass_o,
    input  logic [             W-1:0]               share_decline_i,
    input  logic [             W-1:0]               share_saturated_i,
    input  logic [             W-1:0]               share_limit_i,
    output logic                                    share_apply_o,
    input  logic [ShareCountBits-1:0]               share_free_entries_i,
    input  logic                                    trim_i,

    input  logic [        W-1:0][PregBits-1:0] int_window_i,
    input  logic [CountBits-1:0]               int_window_count_i,
    output logic                               pop_o,
    output logic [CountBits-1:0]               int_pops_o,
    output logic [CountBits-1:0]               int_snap_pops_o,
    input  logic [        W-1:0][PregBits-1:0] fp_window_i,
    input  logic [CountBits-1:0]               fp_window_count_i,
    output logic [CountBits-1:0]               fp_pops_o,
    output logic [CountBits-1:0]               fp_snap_pops_o,

    input  logic [Cfg.Snapshots-1:0] snap_free_i,
    output logic                     snap_capture_o,
    output logic [     SnapBits-1:0] snap_capture_id_o,
    output logic [     SlotBits-1:0] snap_capture_slot_o,

    output logic                                        log_alloc_o,
    output logic       [  CountBits-1:0]                log_alloc_len_o,
    output log_entry_t [          W-1:0]                log_alloc_entry_o,
    output pred_info_t                                  log_alloc_pred_o,
    input  logic       [    RowBits-1:0]                tail_row_i,
    input  logic                                        row_avail_i,
    input  logic       [    RowBits-1:0]                commit_row_i,
    input  logic       [  CountBits-1:0]                commit_slot_i,
    input  logic       [Cfg.RobRows-1:0][CountBits-1:0] row_len_i,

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
    logic [SlotBits-1:0]         rank;         // older slots taking from the same list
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
    logic                 snap_want;
    logic [SlotBits-1:0]  snap_slot;
  } stage_group_t;

  // Move state, registered only in builds with move elimination
  typedef struct packed {
    logic                       elim;                  // destination takes the root register
    logic                       share;                 // offered to the buffer
    logic                       source;                // 0 for rs1, 1 for rs2
    logic                       root_map;              // root read from the map
    logic [ArchBits-1:0]        root_arch;
    logic                       predecline_saturated;
    logic                       predecline_full;
    logic [Operands-1:0][W-1:0] chain;                 // kept moves the operand passed through
    logic                       on_load;               // root is the load of the group's bypass
  } move_slot_t;

  typedef struct packed {move_slot_t [W-1:0] slot;} stage_move_t;

  // Bypass state, registered only in builds with memory bypass
  typedef struct packed {
    logic                elim;             // the load takes the value register
    logic                share;            // offered to the buffer
    logic [SlotBits-1:0] slot;             // the load
    logic                zero;             // value register p0
    logic                outside;          // producer of an earlier group
    logic                last_value;       // value from the last group's value registers
    operand_sel_t        value;
    logic [DistBits-1:0] distance;
    logic [RowBits-1:0]  prod_row;
    logic [SlotBits-1:0] prod_slot;
    logic                predicted;
    logic [SlotBits-1:0] value_rank;       // list position of a value allocated in the group
    logic                value_alloc_int;
    logic                value_alloc_fp;
    logic [W-1:0]        pick_last;        // value register selects, one-hot over all sources
    logic [W-1:0]        pick_stored;
    logic [W-1:0]        pick_int;
    logic [W-1:0]        pick_fp;
    logic                pick_map;
    logic                predecline_full;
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
  stage_group_t r1_result;
  logic         r2_valid_q;
  logic         r2_complete;
  stage_group_t r2_q;
  logic         dispatch_valid_q;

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
      r1_q <= incoming;
    end
  end

  assign incoming = skid_valid_q ? skid_q : decode_req_i;

  assign decode_ready_o = decode_ready_q;


  // R1 TO THE DECODER
  always_comb begin
    r1_group_o = r1_q;
    for (int i = 0; i < W; i++) begin
      r1_group_o.slot[i].valid = r1_valid_q & r1_q.slot[i].valid;
    end
  end

  // R1
  logic [W-1:0][PregBits-1:0] last_preg_q;  // final registers of the group that left R2
  logic [CountBits-1:0] share_offers;
  stage_move_t r1_move;
  stage_move_t r2_move_q;
  logic r2_replay_q;
  stage_byp_t r1_byp;
  stage_byp_t r2_byp_q;
  logic [W-1:0] r1_bypass;
  logic [W-1:0] r2_zero;  // p0 results of R2 that its move state does not show
  logic [W-1:0] value_link;
  logic [W-1:0] value_last;
  logic [W-1:0][SlotBits-1:0] value_slot;
  logic [W-1:0][PregBits-1:0] value_map_preg;
  logic [W-1:0] value_zero;
  logic bypass_fits;
  logic r2_in_flight;
  logic [W-1:0][PregBits-1:0] store_data;  // rs2 of each slot of R2
  logic [W-1:0][PregBits-1:0] alloc_preg;  // register taken from a list, p0 if none
  logic [W-1:0][PregBits-1:0] dest_preg;  // final register of the destination
  logic [W-1:0] byp_here;  // the kept bypass, one-hot
  logic [PregBits-1:0] value_preg;
  logic [PregBits-1:0] value_alloc;  // value register allocated in the group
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
      .stage_move_t (stage_move_t)
  ) u_r1 (
      .group_i             (r1_q),
      .dec_i               (r1_dec_i),
      .map_read_fp_o       (map_read_fp_o),
      .map_read_arch_o     (map_read_arch_o),
      .map_read_preg_i     (map_read_preg_i),
      .map_read_hint_i     (map_read_hint_i),
      .r2_valid_i          (r2_valid_q),
      .r2_group_i          (r2_q),
      .r2_move_i           (r2_move_q),
      .share_offers_i      (share_offers),
      .share_free_entries_i(share_free_entries_i),
      .r2_zero_i           (r2_zero),
      .value_link_o        (value_link),
      .value_last_o        (value_last),
      .value_slot_o        (value_slot),
      .value_map_preg_o    (value_map_preg),
      .value_zero_o        (value_zero),
      .bypass_fits_o       (bypass_fits),
      .bypass_i            (r1_bypass),
      .group_o             (r1_result),
      .move_o              (r1_move)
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
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .incoming_i      (incoming),
        .r1_load_i       (r1_load),
        .kill_i          (kill_i),
        .mismatch_i      (mismatch_i),
        .lookup_o        (lookup_o),
        .lookup_first_o  (lookup_first_o),
        .lookup_load_o   (lookup_load_o),
        .lookup_pc_o     (lookup_pc_o),
        .lookup_history_o(lookup_history_o),
        .dec_i           (r1_dec_i),
        .value_link_i    (value_link),
        .value_last_i    (value_last),
        .value_slot_i    (value_slot),
        .value_map_preg_i(value_map_preg),
        .value_zero_i    (value_zero),
        .fits_i          (bypass_fits),
        .r2_valid_i      (r2_valid_q),
        .r2_group_i      (r2_q),
        .pred_valid_i    (pred_valid_i),
        .pred_confident_i(pred_confident_i),
        .pred_info_i     (pred_info_i),
        .pred_row_i      (pred_row_i),
        .prod_entry_i    (prod_entry_i),
        .r1_row_i        (r1_row_o),
        .row_avail_i     (row_avail_i),
        .commit_row_i    (commit_row_i),
        .commit_slot_i   (commit_slot_i),
        .row_len_i       (row_len_i),
        .byp_o           (r1_byp),
        .bypass_o        (r1_bypass),
        .r2_byp_i        (r2_byp_q),
        .r2_row_i        (tail_row_i),
        .r2_complete_i   (r2_complete),
        .value_alloc_i   (value_alloc),
        .last_preg_i     (last_preg_q),
        .store_data_i    (store_data),
        .dest_preg_i     (dest_preg),
        .r2_in_flight_o  (r2_in_flight),
        .value_preg_o    (value_preg),
        .byp_here_o      (byp_here),
        .byp_zero_o      (byp_zero)
    );
  end else begin : gen_no_bypass
    assign lookup_o         = 1'b0;
    assign lookup_first_o   = 1'b0;
    assign lookup_load_o    = 1'b0;
    assign lookup_pc_o      = '0;
    assign lookup_history_o = '0;
    assign r1_byp           = '0;
    assign r1_bypass        = '0;
    assign r2_in_flight     = 1'b1;
    assign value_preg       = '0;
    assign byp_here         = '0;
    assign byp_zero         = 1'b0;

    logic unused_bypass;
    assign unused_bypass = ^{pred_valid_i, pred_confident_i, pred_info_i, prod_entry_i, value_link,
                             value_last, value_slot, value_map_preg, value_zero, bypass_fits,
                             commit_row_i, commit_slot_i, row_len_i, mismatch_i, store_data};
  end

  // R2 COMPLETION
  logic         int_short;
  logic         fp_short;
  logic         dispatch_blocked;
  logic         r2_ready;
  logic [W-1:0] declined;
  logic         decline_any;

  // A recovery accepted in this cycle does not hold R2 back, because the
  // restore or walk undoes its row, pops and map writes.
  assign int_short        = r2_q.int_pops > int_window_count_i;
  assign fp_short         = r2_q.fp_pops > fp_window_count_i;
  assign dispatch_blocked = dispatch_valid_q & ~dispatch_ready_i;
  assign r2_ready         = r2_valid_q & ~int_short & ~fp_short & row_avail_i & ~dispatch_blocked;
  assign r2_complete      = r2_ready & ~decline_any;

  // R2 REGISTER
  // A declined group stays in R2 in its replay form, whatever else holds it.
  logic         r2_valid_d;
  stage_group_t replay_group;
  stage_move_t  replay_move;
  stage_byp_t   replay_byp;

  assign r2_valid_d = ~kill_i & (r1_advance | (r2_valid_q & ~r2_complete));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_valid_q <= 1'b0;
    end else begin
      r2_valid_q <= r2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r1_advance) begin
      r2_q <= r1_result;
    end else if (decline_any) begin
      r2_q <= replay_group;
    end
  end

  if (Cfg.MovElim) begin : gen_move_state
    // A move whose root is the load is marked on the way into R2, which keeps
    // the compare off R2's share requests.
    stage_move_t r1_move_on_load;

    always_comb begin
      r1_move_on_load = r1_move;
      for (int i = 0; i < W; i++) begin
        logic                link;
        logic [SlotBits-1:0] slot;
        link = r1_move.slot[i].source ? r1_result.slot[i].operand[1].link
                                      : r1_result.slot[i].operand[0].link;
        slot = r1_move.slot[i].source ? r1_result.slot[i].operand[1].slot
                                      : r1_result.slot[i].operand[0].slot;
        r1_move_on_load.slot[i].on_load = link & (slot == r1_byp.slot);
      end
    end

    always_ff @(posedge clk_i) begin
      if (r1_advance) begin
        r2_move_q <= r1_move_on_load;
      end else if (decline_any) begin
        r2_move_q <= replay_move;
      end
    end
  end else begin : gen_no_move_state
    assign r2_move_q = '0;

    logic unused_move;
    assign unused_move = ^{r1_move, replay_move};
  end

  if (Sharing) begin : gen_replay_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        r2_replay_q <= 1'b0;
      end else begin
        r2_replay_q <= ~kill_i & (decline_any | (r2_replay_q & ~r2_complete));
      end
    end
  end else begin : gen_no_replay_state
    assign r2_replay_q = 1'b0;

    logic unused_replay;
    assign unused_replay = r2_replay_q;
  end

  // A value allocated in the group is read from the windows by its rank,
  // which keeps it as short as the destinations.
  stage_byp_t r1_byp_ranked;
  stage_byp_t replay_byp_ranked;

  // The value register is one AND-OR over every source in R2, because it
  // feeds the buffer match ahead of the decline. The selects are therefore
  // decoded before the register.
  function automatic stage_byp_t with_picks(stage_byp_t byp);
    stage_byp_t picked;
    picked = byp;
    for (int k = 0; k < W; k++) begin
      picked.pick_last[k] = ~byp.value.link & byp.value.last & (byp.value.slot == SlotBits'(k));
      picked.pick_stored[k] = ~byp.value.link & byp.last_value & (byp.value.slot == SlotBits'(k));
      picked.pick_int[k] = byp.value.link & byp.value_alloc_int & (byp.value_rank == SlotBits'(k));
      picked.pick_fp[k] = byp.value.link & byp.value_alloc_fp & (byp.value_rank == SlotBits'(k));
    end
    picked.pick_map = ~byp.value.link & ~byp.value.last & ~byp.last_value;
    return picked;
  endfunction

  always_comb begin
    stage_byp_t r1_ranked;
    stage_byp_t replay_ranked;
    r1_ranked     = r1_byp;
    replay_ranked = replay_byp;
    for (int k = 0; k < W; k++) begin
      if (r1_byp.value.slot == SlotBits'(k)) begin
        r1_ranked.value_rank      = r1_result.slot[k].rank;
        r1_ranked.value_alloc_int = r1_result.slot[k].alloc_int;
        r1_ranked.value_alloc_fp  = r1_result.slot[k].alloc_fp;
      end
      if (replay_byp.value.slot == SlotBits'(k)) begin
        replay_ranked.value_rank      = replay_group.slot[k].rank;
        replay_ranked.value_alloc_int = replay_group.slot[k].alloc_int;
        replay_ranked.value_alloc_fp  = replay_group.slot[k].alloc_fp;
      end
    end
    r1_byp_ranked     = with_picks(r1_ranked);
    replay_byp_ranked = with_picks(replay_ranked);
  end

  if (Cfg.MemByp) begin : gen_byp_state
    always_ff @(posedge clk_i) begin
      if (r1_advance) begin
        r2_byp_q <= r1_byp_ranked;
      end else if (decline_any) begin
        r2_byp_q <= replay_byp_ranked;
      end
    end
  end else begin : gen_no_byp_state
    assign r2_byp_q = '0;

    logic unused_byp;
    assign unused_byp = ^{r1_byp_ranked, replay_byp_ranked};
  end

  // R2 ASSIGNMENT

  // The muxes are AND-OR over the W real entries, so a non-power-of-two
  // width has no out-of-range select.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      alloc_preg[i] = '0;
      for (int k = 0; k < W; k++) begin
        if (r2_q.slot[i].rank == SlotBits'(k)) begin
          alloc_preg[i] = alloc_preg[i]
                        | (int_window_i[k] & {PregBits{r2_q.slot[i].alloc_int}})
                        | (fp_window_i[k] & {PregBits{r2_q.slot[i].alloc_fp}});
        end
      end
    end
  end

  always_comb begin
    value_alloc = '0;
    for (int k = 0; k < W; k++) begin
      value_alloc = value_alloc
                  | (int_window_i[k] & {PregBits{r2_byp_q.pick_int[k]}})
                  | (fp_window_i[k] & {PregBits{r2_byp_q.pick_fp[k]}});
    end
  end

  // R2 OPERAND SELECT
  // Links only name slots that take a register, a zero idiom or the
  // bypass, because R1 follows every kept move to its root. A link to the
  // bypassed load reads its value register, which is put in after the
  // select so the shares sent to the buffer keep the short path.
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_alloc;  // a link reads the slot's allocation
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_preg;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        operand_alloc[i][j] = '0;
        for (int k = 0; k < W; k++) begin
          if (r2_q.slot[i].operand[j].slot == SlotBits'(k)) begin
            operand_alloc[i][j] = operand_alloc[i][j]
                                | (alloc_preg[k] & {PregBits{r2_q.slot[i].operand[j].link}})
                                | (last_preg_q[k] & {PregBits{r2_q.slot[i].operand[j].last}});
          end
        end
        if (!r2_q.slot[i].operand[j].link && !r2_q.slot[i].operand[j].last) begin
          operand_alloc[i][j] = r2_q.slot[i].operand[j].map_preg;
        end

        operand_preg[i][j] = operand_alloc[i][j];
        if (r2_q.slot[i].operand[j].link && r2_byp_q.elim
            && r2_q.slot[i].operand[j].slot == r2_byp_q.slot) begin
          operand_preg[i][j] = value_preg;
        end
      end

      dest_preg[i] = alloc_preg[i];
      if (r2_move_q.slot[i].elim) begin
        dest_preg[i] = r2_move_q.slot[i].source ? operand_preg[i][1] : operand_preg[i][0];
      end
      if (byp_here[i]) begin
        dest_preg[i] = value_preg;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_complete) begin
      last_preg_q <= dest_preg;
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      store_data[i] = operand_preg[i][1];
    end
  end


  // SHARE REQUESTS
  // A move that reads the bypassed load shares its value register, and
  // none when that is p0.
  logic [W-1:0] through;  // eliminated moves whose root is the bypassed load
  logic [W-1:0] share_made;  // shares that the group makes if it completes

  always_comb begin
    share_valid_o = '0;
    share_fp_o    = '0;
    share_preg_o  = '0;
    share_new_o   = '0;
    share_offers  = '0;
    through       = '0;
    share_made    = '0;
    for (int i = 0; i < W; i++) begin
      logic source_link;
      source_link = r2_move_q.slot[i].source ? r2_q.slot[i].operand[1].link
                                             : r2_q.slot[i].operand[0].link;
      if (Cfg.MovElim) begin
        through[i] = r2_move_q.slot[i].elim & r2_move_q.slot[i].on_load & r2_byp_q.elim;
        share_made[i] = r2_move_q.slot[i].share & ~(through[i] & byp_zero);
        share_fp_o[i] = r2_q.slot[i].rd_fp;
        share_preg_o[i] = through[i] ? value_preg
                                     : r2_move_q.slot[i].source ? operand_alloc[i][1] : operand_alloc[i][0];
        share_new_o[i] = through[i] ? r2_byp_q.value.link : source_link;
      end
      if (Cfg.MemByp && byp_here[i]) begin
        share_made[i]   = r2_byp_q.share & ~byp_zero;
        share_fp_o[i]   = r2_q.slot[i].rd_fp;
        share_preg_o[i] = value_preg;
        share_new_o[i]  = r2_byp_q.value.link;
      end
      share_valid_o[i] = r2_valid_q & share_made[i];
      share_offers = share_offers + CountBits'(share_valid_o[i]);
    end
  end

  // A bypass whose producer left flight is declined, and so is every move
  // through it. Their replay then renames the load and the moves normally,
  // so it offers no new share for the load's register.
  logic         flight_fail;
  logic [W-1:0] declined_buffer;
  logic [W-1:0] declined_counted;

  assign flight_fail = Cfg.MemByp & r2_valid_q & r2_byp_q.elim & r2_byp_q.outside & ~r2_in_flight;
  assign declined_buffer = Sharing ? share_decline_i & share_valid_o : '0;
  assign declined = declined_buffer | ({W{flight_fail}} & (byp_here | through));
  assign decline_any = |declined;

  // A flight decline counts only as a declined bypass, also where the buffer
  // declined the same offer.
  assign declined_counted = declined_buffer & ~({W{flight_fail}} & (byp_here | through));
  assign share_apply_o = Sharing & r2_complete;
  assign share_bypass_o = byp_here & share_valid_o;

  // P0 results that R1 cannot see in the move state
  assign r2_zero = {W{byp_zero}} & (byp_here | through);

  // HINTS
  always_comb begin
    for (int i = 0; i < W; i++) begin
      hint_set_valid_o[i] = declined_buffer[i] & share_limit_i[i] & r2_move_q.slot[i].root_map
                          & r2_move_q.slot[i].elim;
      hint_set_fp_o[i] = Cfg.MovElim & r2_q.slot[i].rd_fp;
      hint_set_arch_o[i] = r2_move_q.slot[i].root_arch;
    end
  end

  // REPLAY
  rmr_rename_replay #(
      .Cfg          (Cfg),
      .stage_group_t(stage_group_t),
      .stage_move_t (stage_move_t),
      .stage_byp_t  (stage_byp_t)
  ) u_replay (
      .group_i       (r2_q),
      .move_i        (r2_move_q),
      .byp_i         (r2_byp_q),
      .declined_i    (declined),
      .byp_here_i    (byp_here),
      .replay_group_o(replay_group),
      .replay_move_o (replay_move),
      .replay_byp_o  (replay_byp)
  );

  // MAP WRITES AND POPS
  always_comb begin
    for (int i = 0; i < W; i++) begin
      map_write_valid_o[i] = r2_complete & r2_q.slot[i].rd_valid;
      map_write_fp_o[i]    = r2_q.slot[i].rd_fp;
      map_write_arch_o[i]  = r2_q.slot[i].rd;
      map_write_preg_o[i]  = dest_preg[i];
    end
  end

  // The counts are registered and the pop itself late, so the lists select on it last
  assign pop_o           = r2_complete;
  assign int_pops_o      = r2_q.int_pops;
  assign fp_pops_o       = r2_q.fp_pops;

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
        log_alloc_entry_o[i].alloc    = r2_q.slot[i].alloc_int | r2_q.slot[i].alloc_fp;
        log_alloc_entry_o[i].share    = share_made[i];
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

  // Pops up to the branch are counted here and not in R1, which keeps them
  // off the R1 path through the move pre-decline.
  always_comb begin
    int_snap_pops_o = '0;
    fp_snap_pops_o  = '0;
    for (int i = 0; i < W; i++) begin
      if (SlotBits'(i) <= r2_q.snap_slot) begin
        int_snap_pops_o = int_snap_pops_o + CountBits'(r2_q.slot[i].alloc_int);
        fp_snap_pops_o  = fp_snap_pops_o + CountBits'(r2_q.slot[i].alloc_fp);
      end
    end
  end

  // DISPATCH REGISTER
  logic          dispatch_valid_d;
  dispatch_rsp_t dispatch_q;
  dispatch_rsp_t dispatch_d;

  always_comb begin
    dispatch_d     = '0;
    dispatch_d.row = tail_row_i;
    for (int i = 0; i < W; i++) begin
      if (r2_q.slot[i].valid) begin
        dispatch_d.slot[i].valid      = 1'b1;
        dispatch_d.slot[i].rd.valid   = r2_q.slot[i].rd_valid;
        dispatch_d.slot[i].rd.fp      = r2_q.slot[i].rd_valid & r2_q.slot[i].rd_fp;
        dispatch_d.slot[i].rd.preg    = dest_preg[i];
        dispatch_d.slot[i].move_elim  = r2_move_q.slot[i].elim;
        dispatch_d.slot[i].byp_load   = byp_here[i];
        dispatch_d.slot[i].zero_idiom = r2_q.slot[i].zero_idiom;
        dispatch_d.slot[i].payload    = r2_q.slot[i].payload;
        if (r2_q.slot[i].src_valid[0]) begin
          dispatch_d.slot[i].rs1.valid = 1'b1;
          dispatch_d.slot[i].rs1.fp    = r2_q.slot[i].src_fp[0];
          dispatch_d.slot[i].rs1.preg  = operand_preg[i][0];
        end
        if (r2_q.slot[i].src_valid[1]) begin
          dispatch_d.slot[i].rs2.valid = 1'b1;
          dispatch_d.slot[i].rs2.fp    = r2_q.slot[i].src_fp[1];
          dispatch_d.slot[i].rs2.preg  = operand_preg[i][1];
        end
        if (r2_q.slot[i].src_valid[2]) begin
          dispatch_d.slot[i].rs3.valid = 1'b1;
          dispatch_d.slot[i].rs3.fp    = r2_q.slot[i].src_fp[2];
          dispatch_d.slot[i].rs3.preg  = operand_preg[i][2];
        end
        if (snap_capture_o && r2_q.snap_slot == SlotBits'(i)) begin
          dispatch_d.slot[i].snap_valid = 1'b1;
          dispatch_d.slot[i].snap_id    = snap_free_id;
        end
      end
    end
  end

  assign dispatch_valid_d = ~kill_i & (r2_complete | dispatch_blocked);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_valid_q <= 1'b0;
    end else begin
      dispatch_valid_q <= dispatch_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_complete) begin
      dispatch_q <= dispatch_d;
    end
  end

  assign dispatch_valid_o = dispatch_valid_q;
  assign dispatch_rsp_o   = dispatch_q;

  // EVENTS
  logic   [CountBits-1:0] move_count;
  logic   [CountBits-1:0] elim_count;
  logic   [CountBits-1:0] zero_idiom_count;
  logic   [CountBits-1:0] predecline_saturated_count;
  logic   [CountBits-1:0] predecline_full_count;
  logic   [CountBits-1:0] decline_saturated_count;
  logic   [CountBits-1:0] decline_full_count;
  event_t                 event_d;
  event_t                 event_q;

  always_comb begin
    move_count                 = '0;
    elim_count                 = '0;
    zero_idiom_count           = '0;
    predecline_saturated_count = '0;
    predecline_full_count      = CountBits'(r2_byp_q.predecline_full);
    decline_saturated_count    = '0;
    decline_full_count         = '0;
    for (int i = 0; i < W; i++) begin
      move_count = move_count + CountBits'(r2_q.slot[i].move);
      elim_count = elim_count + CountBits'(r2_move_q.slot[i].elim);
      zero_idiom_count = zero_idiom_count + CountBits'(r2_q.slot[i].zero_idiom);
      predecline_saturated_count = predecline_saturated_count
                                 + CountBits'(r2_move_q.slot[i].predecline_saturated);
      predecline_full_count = predecline_full_count + CountBits'(r2_move_q.slot[i].predecline_full);
      decline_saturated_count = decline_saturated_count
                              + CountBits'(declined_counted[i] & share_saturated_i[i]);
      decline_full_count = decline_full_count
                         + CountBits'(declined_counted[i] & !share_saturated_i[i]);
    end
  end

  always_comb begin
    event_d                      = '0;
    event_d.renamed              = r2_complete ? r2_q.length : '0;
    event_d.move_eligible        = r2_complete ? move_count : '0;
    event_d.move_eliminated      = r2_complete ? elim_count : '0;
    event_d.zero_idiom           = r2_complete ? zero_idiom_count : '0;
    event_d.predecline_saturated = r2_complete ? predecline_saturated_count : '0;
    event_d.predecline_full      = r2_complete ? predecline_full_count : '0;
    event_d.decline_saturated    = decline_saturated_count;
    event_d.decline_full         = decline_full_count;
    event_d.trim                 = trim_i;
    event_d.snap_taken           = snap_capture_o;
    event_d.snap_unavailable     = r2_complete & r2_q.snap_want & ~snap_any_free;
    event_d.walk_cycle           = walk_cycle_i;
    event_d.stall_int_regs       = r2_valid_q & int_short;
    event_d.stall_fp_regs        = r2_valid_q & fp_short;
    event_d.stall_row            = r2_valid_q & ~row_avail_i;
    event_d.stall_dispatch       = r2_valid_q & dispatch_blocked;
    event_d.stall_recovery       = rec_busy_i;
    event_d.byp_predicted        = r2_complete & r2_byp_q.predicted;
    event_d.byp_made             = r2_complete & r2_byp_q.elim;
    event_d.byp_declined         = r2_complete & r2_byp_q.predicted & ~r2_byp_q.elim;
    event_d.byp_mismatch         = Cfg.MemByp & mismatch_i;
    event_d.train_dropped        = Cfg.MemByp ? train_dropped_i : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= event_d;
    end
  end

  assign event_o = event_q;

  // ASSERTIONS
  logic [W-1:0] dispatch_byp;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      dispatch_byp[i] = dispatch_rsp_o.slot[i].byp_load;
    end
  end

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

  a_dispatch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o && !dispatch_ready_i && !kill_i
    |=> dispatch_valid_o && $stable(
      dispatch_rsp_o
  ))
  else $error("dispatch response changed while stalled");

  a_dispatch_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dispatch_valid_o |-> dispatch_rsp_o.slot[0].valid)
  else $error("dispatch group without slot 0");

  a_pops_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !pop_o || (int_pops_o <= int_window_count_i && fp_pops_o <= fp_window_count_i))
  else $error("pops beyond the free-list window");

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

      a_dispatch_prefix :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].valid |-> dispatch_rsp_o.slot[i-1].valid)
      else $error("dispatch slot valids are not a prefix");
    end

    for (genvar k = 0; k < i; k++) begin : gen_pair
      a_one_snapshot :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].snap_valid
        |-> !dispatch_rsp_o.slot[k].snap_valid)
      else $error("two snapshots in one group");

      a_last_writer_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_valid_q && r2_q.slot[i].rd_valid && r2_q.slot[k].rd_valid
        && r2_q.slot[i].rd_fp == r2_q.slot[k].rd_fp && r2_q.slot[i].rd == r2_q.slot[k].rd
        |-> !r2_q.slot[k].last_writer)
      else $error("older slot marked as the last writer");
    end

    a_no_p0_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && r2_q.slot[i].alloc_int |-> alloc_preg[i] != '0)
    else $error("p0 allocated");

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

    // R1 takes a hint without looking at the register, so a p0 root is
    // always eliminated only while the map keeps hints off p0.
    for (genvar p = 0; p < Ports; p++) begin : gen_move_port
      a_no_hint_on_p0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r1_valid_q && map_read_hint_i[p] && !map_read_fp_o[p] |-> map_read_preg_i[p] != '0)
      else $error("saturation hint on a mapping to p0");
    end

    for (genvar i = 0; i < W; i++) begin : gen_move_slot
      a_share_from_candidate :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_valid_o[i] |-> (r2_q.slot[i].move && r2_move_q.slot[i].elim) || byp_here[i])
      else $error("share request from a slot that is no kept move or bypass");

      a_elim_no_pop :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_valid_q && r2_move_q.slot[i].elim
        |-> r2_q.slot[i].move && !r2_q.slot[i].alloc_int && !r2_q.slot[i].alloc_fp)
      else $error("eliminated move takes a register");

      a_unshared_elim_p0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        r2_complete && r2_move_q.slot[i].elim && !r2_move_q.slot[i].share
        |-> !r2_q.slot[i].rd_fp && dest_preg[i] == '0)
      else $error("eliminated move without a share and a root other than p0");

      if (i == 0) begin : gen_first
        a_no_new_share_slot0 :
        assert property (@(posedge clk_i) disable iff (!rst_ni) share_valid_o[i] |-> !share_new_o[i])
        else $error("new-register share in slot 0");
      end else begin : gen_later
        a_new_share_in_group :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          share_valid_o[i] && share_new_o[i] && !byp_here[i] && !through[i]
          |-> share_root_slot[i] < SlotBits'(i)
              && (r2_q.slot[share_root_slot[i]].alloc_int || r2_q.slot[share_root_slot[i]].alloc_fp))
        else $error("new-register share of a slot that takes no register");
      end

      a_dispatch_elim_source :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o && dispatch_rsp_o.slot[i].move_elim
        |-> (dispatch_rsp_o.slot[i].rs1.valid
             && dispatch_rsp_o.slot[i].rd.preg == dispatch_rsp_o.slot[i].rs1.preg)
            || (dispatch_rsp_o.slot[i].rs2.valid
             && dispatch_rsp_o.slot[i].rd.preg == dispatch_rsp_o.slot[i].rs2.preg))
      else $error("eliminated move does not take its source register");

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
  end else begin : gen_plain_checks
    a_no_hint :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hint_set_valid_o == '0)
    else $error("saturation hint in a build without move elimination");

    for (genvar i = 0; i < W; i++) begin : gen_plain_slot
      a_no_move_elim :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        dispatch_valid_o |-> !dispatch_rsp_o.slot[i].move_elim)
      else $error("move_elim set in a build without move elimination");
    end
  end

  // Sharing
  if (Sharing) begin : gen_share_checks
    // A replay offers a subset of the first offer, so only the flight test
    // of its bypass can decline it.
    a_replay_not_declined :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_valid_q && r2_replay_q |-> declined_buffer == '0 && (!decline_any || flight_fail))
    else $error("replay declined other than by the flight test");

    a_decline_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (share_decline_i & ~share_valid_o) == '0)
    else $error("decline of a share that was not offered");

    a_saturated_declined :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (share_saturated_i & share_valid_o & ~share_decline_i) == '0)
    else $error("saturation cause without a decline");

    for (genvar i = 0; i < W; i++) begin : gen_share_slot
      a_share_not_p0 :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        share_valid_o[i] |-> share_fp_o[i] || share_preg_o[i] != '0)
      else $error("share of p0 offered");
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
      r2_complete && r2_byp_q.elim && !r2_byp_q.outside
      |-> r2_byp_q.prod_slot < r2_byp_q.slot
          && r2_q.slot[r2_byp_q.prod_slot].mem == RmrLogMemStore
          && value_preg == operand_preg[r2_byp_q.prod_slot][1])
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
      r2_complete && r2_byp_q.elim && r2_byp_q.last_value
      |-> value_preg == (last_store_q[r2_byp_q.prod_slot]
                         ? dispatch_rsp_o.slot[r2_byp_q.prod_slot].rs2.preg
                         : dispatch_rsp_o.slot[r2_byp_q.prod_slot].rd.preg))
    else $error("bypass value is not the value register of the producer in the last group");

    a_byp_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete && r2_byp_q.elim && r2_byp_q.outside |-> r2_in_flight)
    else $error("bypass completed with a producer out of flight");

    a_byp_flight_declines :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flight_fail |-> decline_any && !r2_complete)
    else $error("flight failure without a decline");

    a_dispatch_byp_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_o |-> $onehot0(
        dispatch_byp
    ))
    else $error("more than one bypassed load in a group");
  end else begin : gen_no_byp_checks
    a_no_byp_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_o |-> dispatch_byp == '0)
    else $error("byp_load set in a build without memory bypass");
  end

  for (genvar p = 0; p < Ports; p++) begin : gen_port_checks
    a_x0_reads_p0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r1_valid_q && !map_read_fp_o[p] && map_read_arch_o[p] == '0 |-> map_read_preg_i[p] == '0)
    else $error("integer x0 does not read p0");
  end

endmodule
