// Rename pipeline: skid buffer, R1, R2 and the dispatch register.
module rmr_rename_pipe
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t Cfg = RmrCfgDefault,
  parameter type decode_req_t = logic,
  parameter type dispatch_rsp_t = logic,
  parameter type event_t = logic,
  parameter type dec_slot_t = logic,
  parameter type log_entry_t = logic,
  localparam int unsigned W         = Cfg.Width,
  localparam int unsigned Ports     = 4 * W,
  localparam int unsigned PregBits  = rmr_preg_bits(Cfg),
  localparam int unsigned ArchBits  = rmr_arch_bits(Cfg),
  localparam int unsigned RowBits   = rmr_row_bits(Cfg),
  localparam int unsigned SlotBits  = rmr_slot_bits(Cfg),
  localparam int unsigned CountBits = rmr_count_bits(Cfg),
  localparam int unsigned SnapBits  = rmr_snap_bits(Cfg),
  localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg)
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  input  logic                           decode_valid_i,
  output logic                           decode_ready_o,
  input  decode_req_t                    decode_req_i,

  output logic                           dispatch_valid_o,
  input  logic                           dispatch_ready_i,
  output dispatch_rsp_t                  dispatch_rsp_o,

  output decode_req_t                    r1_group_o,
  input  dec_slot_t [W-1:0]              r1_dec_i,

  output logic [Ports-1:0]               map_read_fp_o,
  output logic [Ports-1:0][ArchBits-1:0] map_read_arch_o,
  input  logic [Ports-1:0][PregBits-1:0] map_read_preg_i,
  input  logic [Ports-1:0]               map_read_hint_i,
  output logic [W-1:0]                   map_write_valid_o,
  output logic [W-1:0]                   map_write_fp_o,
  output logic [W-1:0][ArchBits-1:0]     map_write_arch_o,
  output logic [W-1:0][PregBits-1:0]     map_write_preg_o,
  output logic [W-1:0]                   hint_set_valid_o,
  output logic [W-1:0]                   hint_set_fp_o,
  output logic [W-1:0][ArchBits-1:0]     hint_set_arch_o,

  output logic [W-1:0]                   share_valid_o,
  output logic [W-1:0]                   share_fp_o,
  output logic [W-1:0][PregBits-1:0]     share_preg_o,
  output logic [W-1:0]                   share_new_o,
  input  logic [W-1:0]                   share_decline_i,
  input  logic [W-1:0]                   share_saturated_i,
  output logic                           share_apply_o,
  input  logic [ShareCountBits-1:0]      share_free_entries_i,
  input  logic                           trim_i,

  input  logic [W-1:0][PregBits-1:0]     int_window_i,
  input  logic [CountBits-1:0]           int_window_count_i,
  output logic [CountBits-1:0]           int_pops_o,
  output logic [CountBits-1:0]           int_snap_pops_o,
  input  logic [W-1:0][PregBits-1:0]     fp_window_i,
  input  logic [CountBits-1:0]           fp_window_count_i,
  output logic [CountBits-1:0]           fp_pops_o,
  output logic [CountBits-1:0]           fp_snap_pops_o,

  input  logic [Cfg.Snapshots-1:0]       snap_free_i,
  output logic                           snap_capture_o,
  output logic [SnapBits-1:0]            snap_capture_id_o,
  output logic [SlotBits-1:0]            snap_capture_slot_o,

  output logic                           log_alloc_o,
  output logic [CountBits-1:0]           log_alloc_len_o,
  output log_entry_t [W-1:0]             log_alloc_entry_o,
  input  logic [RowBits-1:0]             tail_row_i,
  input  logic                           row_avail_i,

  input  logic                           kill_i,
  input  logic                           rec_busy_i,
  input  logic                           rec_busy_next_i,
  input  logic                           walk_cycle_i,

  output event_t                         event_o
);

  localparam int unsigned Operands = 4;  // rs1, rs2, rs3 and the old destination
  localparam int unsigned OldDest = 3;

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
    logic [CountBits-1:0] snap_int_pops;
    logic [CountBits-1:0] snap_fp_pops;
  } stage_group_t;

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
      r1_q <= skid_valid_q ? skid_q : decode_req_i;
    end
  end

  assign decode_ready_o = decode_ready_q;

  // R1 TO THE DECODER
  always_comb begin
    r1_group_o = r1_q;
    for (int i = 0; i < W; i++) begin
      r1_group_o.slot[i].valid = r1_valid_q & r1_q.slot[i].valid;
    end
  end

  // R1 MAP READS
  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < 3; j++) begin
        map_read_fp_o[Operands*i+j]   = r1_dec_i[i].src_fp[j];
        map_read_arch_o[Operands*i+j] = r1_dec_i[i].src[j];
      end
      map_read_fp_o[Operands*i+OldDest]   = r1_dec_i[i].rd_fp;
      map_read_arch_o[Operands*i+OldDest] = r1_dec_i[i].rd;
    end
  end

  // R1 ALLOCATION ORDER
  logic [W-1:0]                writes;
  logic [W-1:0]                alloc_int;
  logic [W-1:0]                alloc_fp;
  logic [  W:0][CountBits-1:0] int_before;  // integer allocations of slots below
  logic [  W:0][CountBits-1:0] fp_before;
  logic [W-1:0][ SlotBits-1:0] rank;
  logic [W-1:0]                snap_branch;
  logic [W-1:0]                snap_first;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      writes[i]      = r1_dec_i[i].valid & r1_dec_i[i].rd_valid;
      alloc_int[i]   = writes[i] & ~r1_dec_i[i].rd_fp & ~r1_dec_i[i].zero_idiom;
      alloc_fp[i]    = writes[i] & r1_dec_i[i].rd_fp;
      snap_branch[i] = r1_dec_i[i].valid & r1_dec_i[i].branch & r1_q.slot[i].low_conf;
    end

    for (int i = 0; i <= W; i++) begin
      int_before[i] = '0;
      fp_before[i]  = '0;
      for (int k = 0; k < i; k++) begin
        int_before[i] = int_before[i] + CountBits'(alloc_int[k]);
        fp_before[i]  = fp_before[i] + CountBits'(alloc_fp[k]);
      end
    end

    for (int i = 0; i < W; i++) begin
      rank[i] = alloc_fp[i] ? SlotBits'(fp_before[i]) : SlotBits'(int_before[i]);
    end

    for (int i = 0; i < W; i++) begin
      snap_first[i] = snap_branch[i];
      for (int k = 0; k < i; k++) begin
        snap_first[i] = snap_first[i] & ~snap_branch[k];
      end
    end
  end

  // R1 OPERAND POINTERS
  // A pointer into R2 is only taken when R2 completes in the same cycle, so
  // the last-group register holds its target when this group reaches R2.
  logic [W-1:0][Operands-1:0]               operand_fp;
  logic [W-1:0][Operands-1:0][ArchBits-1:0] operand_arch;
  logic [W-1:0][Operands-1:0]               operand_link;
  logic [W-1:0][Operands-1:0][SlotBits-1:0] operand_link_slot;
  logic [W-1:0][Operands-1:0][       W-1:0] r2_match;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < 3; j++) begin
        operand_fp[i][j]        = r1_dec_i[i].src_fp[j];
        operand_arch[i][j]      = r1_dec_i[i].src[j];
        operand_link[i][j]      = r1_dec_i[i].src_link[j];
        operand_link_slot[i][j] = r1_dec_i[i].src_slot[j];
      end
      operand_fp[i][OldDest]        = r1_dec_i[i].rd_fp;
      operand_arch[i][OldDest]      = r1_dec_i[i].rd;
      operand_link[i][OldDest]      = r1_dec_i[i].old_link;
      operand_link_slot[i][OldDest] = r1_dec_i[i].old_slot;

      for (int j = 0; j < Operands; j++) begin
        for (int k = 0; k < W; k++) begin
          r2_match[i][j][k] = r2_valid_q & r2_q.slot[k].rd_valid & r2_q.slot[k].last_writer
                            & (r2_q.slot[k].rd_fp == operand_fp[i][j])
                            & (r2_q.slot[k].rd == operand_arch[i][j]);
        end
      end
    end
  end

  // R1 RESULT
  always_comb begin
    r1_result = '0;
    for (int i = 0; i < W; i++) begin
      r1_result.slot[i].valid       = r1_dec_i[i].valid;
      r1_result.slot[i].rd_valid    = writes[i];
      r1_result.slot[i].rd_fp       = r1_dec_i[i].rd_fp;
      r1_result.slot[i].rd          = r1_dec_i[i].rd;
      r1_result.slot[i].last_writer = r1_dec_i[i].last_writer;
      r1_result.slot[i].alloc_int   = alloc_int[i];
      r1_result.slot[i].alloc_fp    = alloc_fp[i];
      r1_result.slot[i].rank        = rank[i];
      r1_result.slot[i].src_valid   = r1_dec_i[i].src_valid;
      r1_result.slot[i].src_fp      = r1_dec_i[i].src_fp;
      r1_result.slot[i].zero_idiom  = writes[i] & r1_dec_i[i].zero_idiom;
      r1_result.slot[i].move        = writes[i] & r1_dec_i[i].move;
      r1_result.slot[i].payload     = r1_q.slot[i].payload;

      for (int j = 0; j < Operands; j++) begin
        r1_result.slot[i].operand[j].link     = operand_link[i][j];
        r1_result.slot[i].operand[j].last     = ~operand_link[i][j] & (|r2_match[i][j]);
        r1_result.slot[i].operand[j].map_preg = map_read_preg_i[Operands*i+j];
        r1_result.slot[i].operand[j].slot     = operand_link[i][j] ? operand_link_slot[i][j] : '0;

        // The last writer of a register in R2 is unique, so an OR encodes it.
        for (int k = 0; k < W; k++) begin
          if (!operand_link[i][j] && r2_match[i][j][k]) begin
            r1_result.slot[i].operand[j].slot |= SlotBits'(k);
          end
        end
      end

      r1_result.length = r1_result.length + CountBits'(r1_dec_i[i].valid);
      if (snap_first[i]) begin
        r1_result.snap_want     = 1'b1;
        r1_result.snap_slot     = SlotBits'(i);
        r1_result.snap_int_pops = int_before[i+1];
        r1_result.snap_fp_pops  = fp_before[i+1];
      end
    end
    r1_result.int_pops = int_before[W];
    r1_result.fp_pops  = fp_before[W];
  end

  // R2 REGISTER
  logic r2_valid_d;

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
    end
  end

  // R2 COMPLETION
  logic int_short;
  logic fp_short;
  logic dispatch_blocked;

  // A recovery accepted in this cycle does not hold R2 back, because the
  // restore or walk undoes its row, pops and map writes.
  assign int_short        = r2_q.int_pops > int_window_count_i;
  assign fp_short         = r2_q.fp_pops > fp_window_count_i;
  assign dispatch_blocked = dispatch_valid_q & ~dispatch_ready_i;
  assign r2_complete      = r2_valid_q & ~int_short & ~fp_short & row_avail_i & ~dispatch_blocked;

  // R2 ASSIGNMENT
  logic [W-1:0][PregBits-1:0] new_preg;
  logic [W-1:0][PregBits-1:0] last_preg_q;

  // The muxes are AND-OR over the W real entries, so a non-power-of-two
  // width has no out-of-range select.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      new_preg[i] = '0;
      for (int k = 0; k < W; k++) begin
        if (r2_q.slot[i].rank == SlotBits'(k)) begin
          new_preg[i] = new_preg[i]
                      | (int_window_i[k] & {PregBits{r2_q.slot[i].alloc_int}})
                      | (fp_window_i[k] & {PregBits{r2_q.slot[i].alloc_fp}});
        end
      end
    end
  end

  // R2 OPERAND SELECT
  logic [W-1:0][Operands-1:0][PregBits-1:0] operand_preg;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      for (int j = 0; j < Operands; j++) begin
        operand_preg[i][j] = '0;
        for (int k = 0; k < W; k++) begin
          if (r2_q.slot[i].operand[j].slot == SlotBits'(k)) begin
            operand_preg[i][j] = operand_preg[i][j]
                               | (new_preg[k] & {PregBits{r2_q.slot[i].operand[j].link}})
                               | (last_preg_q[k] & {PregBits{r2_q.slot[i].operand[j].last}});
          end
        end
        if (!r2_q.slot[i].operand[j].link && !r2_q.slot[i].operand[j].last) begin
          operand_preg[i][j] = r2_q.slot[i].operand[j].map_preg;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r2_complete) begin
      last_preg_q <= new_preg;
    end
  end

  // MAP WRITES AND POPS
  always_comb begin
    for (int i = 0; i < W; i++) begin
      map_write_valid_o[i] = r2_complete & r2_q.slot[i].rd_valid;
      map_write_fp_o[i]    = r2_q.slot[i].rd_fp;
      map_write_arch_o[i]  = r2_q.slot[i].rd;
      map_write_preg_o[i]  = new_preg[i];
    end
  end

  assign int_pops_o      = r2_complete ? r2_q.int_pops : '0;
  assign fp_pops_o       = r2_complete ? r2_q.fp_pops : '0;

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
        log_alloc_entry_o[i].new_preg = new_preg[i];
        log_alloc_entry_o[i].old_preg = operand_preg[i][OldDest];
      end
    end
  end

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
  assign int_snap_pops_o     = r2_q.snap_int_pops;
  assign fp_snap_pops_o      = r2_q.snap_fp_pops;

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
        dispatch_d.slot[i].rd.preg    = new_preg[i];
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
  logic [CountBits-1:0] move_count;
  logic [CountBits-1:0] zero_idiom_count;

  always_comb begin
    move_count       = '0;
    zero_idiom_count = '0;
    for (int i = 0; i < W; i++) begin
      move_count       = move_count + CountBits'(r2_q.slot[i].move);
      zero_idiom_count = zero_idiom_count + CountBits'(r2_q.slot[i].zero_idiom);
    end
  end

  always_comb begin
    event_o                  = '0;
    event_o.renamed          = r2_complete ? r2_q.length : '0;
    event_o.move_eligible    = r2_complete ? move_count : '0;
    event_o.zero_idiom       = r2_complete ? zero_idiom_count : '0;
    event_o.snap_taken       = snap_capture_o;
    event_o.snap_unavailable = r2_complete & r2_q.snap_want & ~snap_any_free;
    event_o.walk_cycle       = walk_cycle_i;
    event_o.stall_int_regs   = r2_valid_q & int_short;
    event_o.stall_fp_regs    = r2_valid_q & fp_short;
    event_o.stall_row        = r2_valid_q & ~row_avail_i;
    event_o.stall_dispatch   = r2_valid_q & dispatch_blocked;
    event_o.stall_recovery   = rec_busy_i;
  end

    assign hint_set_valid_o = '0;
  assign hint_set_fp_o    = '0;
  assign hint_set_arch_o  = '0;
  assign share_valid_o    = '0;
  assign share_fp_o       = '0;
  assign share_preg_o     = '0;
  assign share_new_o      = '0;
  assign share_apply_o    = 1'b0;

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
    int_pops_o <= int_window_count_i && fp_pops_o <= fp_window_count_i)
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
      r2_complete && r2_q.slot[i].alloc_int |-> new_preg[i] != '0)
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

  for (genvar p = 0; p < Ports; p++) begin : gen_port_checks
    a_x0_reads_p0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r1_valid_q && !map_read_fp_o[p] && map_read_arch_o[p] == '0 |-> map_read_preg_i[p] == '0)
    else $error("integer x0 does not read p0");
  end

endmodule
