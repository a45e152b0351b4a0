// Memory bypass in the rename pipeline: lookup, producer in R1, value and flight test in R2.
module rmr_rename_bypass
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  type         decode_req_t  = logic,
    parameter  type         dec_slot_t    = logic,
    parameter  type         stage_group_t = logic,
    parameter  type         stage_byp_t   = logic,
    parameter  type         log_entry_t   = logic,
    parameter  type         pred_info_t   = logic,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned RowBits       = rmr_row_bits(Cfg),
    localparam int unsigned SlotBits      = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg),
    localparam int unsigned AgeBits       = rmr_row_count_bits(Cfg),
    localparam int unsigned ArchBits      = rmr_arch_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup
    input  decode_req_t                    incoming_i,
    input  logic                           r1_load_i,
    input  logic                           kill_i,
    input  logic                           mismatch_i,
    output logic                           lookup_o,
    output logic                           lookup_first_o,
    output logic                           lookup_load_o,
    output logic        [  Cfg.PcBits-1:0] lookup_pc_o,
    output logic        [Cfg.HistBits-1:0] lookup_history_o,

    // R1
    input dec_slot_t [W-1:0] dec_i,

    input logic [W-1:0]               value_link_i,
    input logic [W-1:0]               value_last_i,
    input logic [W-1:0][SlotBits-1:0] value_slot_i,
    input logic [W-1:0][PregBits-1:0] value_map_preg_i,
    input logic [W-1:0]               value_zero_i,
    input logic                       fits_i,

    input logic         r2_valid_i,
    input stage_group_t r2_group_i,

    input logic                     pred_valid_i,
    input logic                     pred_confident_i,
    input pred_info_t               pred_info_i,
    input logic       [RowBits-1:0] pred_row_i,
    input log_entry_t [      W-1:0] prod_entry_i,

    input logic [    RowBits-1:0]                r1_row_i,
    input logic                                  row_avail_i,
    input logic [    RowBits-1:0]                commit_row_i,
    input logic [  CountBits-1:0]                commit_slot_i,
    input logic [Cfg.RobRows-1:0][CountBits-1:0] row_len_i,

    output stage_byp_t         byp_o,
    output logic       [W-1:0] predicted_o,  // the load with a confident prediction
    output logic       [W-1:0] bypass_o,     // the load taking a value register
    output logic               take_o,       // the same, for any slot

    // R2
    input stage_byp_t r2_byp_i,
    input logic r1_advance_i,  // R2 takes R1's bypass in the next cycle
    input logic [AgeBits-1:0] rows_used_next_i,
    input logic [CountBits-1:0] commit_slot_next_i,
    input logic [Cfg.RobRows-1:0][CountBits-1:0] row_len_next_i,
    input logic [RowBits-1:0] r2_row_i,
    input logic r2_complete_i,
    input logic [W-1:0][PregBits-1:0] last_preg_i,
    input logic [W-1:0][PregBits-1:0] store_data_i,
    input logic [W-1:0][PregBits-1:0] dest_preg_i,
    input logic [W-1:0] value_zero_early_i,  // the value registers of R2 that are p0
    output logic r2_in_flight_o,
    output logic r2_flight_fail_o,  // R2's bypass names a producer outside the group that left flight
    output logic [PregBits-1:0] value_outside_o,  // value register not allocated in the group
    output logic [W-1:0] byp_here_o,  // the kept bypass, one-hot
    output logic byp_zero_o  // its value register is p0
);

  localparam int unsigned Rows = Cfg.RobRows;

  // Rows from the commit row up to the load's row. The load's row equals
  // the commit row both with no row in flight and with every row in flight
  // ahead of it, and the second counts as R, or a full ROB would decline
  // every bypass of a group waiting for a row.
  function automatic logic [AgeBits-1:0] load_age(logic [RowBits-1:0] load_row,
                                                  logic [RowBits-1:0] commit_row, logic full);
    logic [RowBits:0] diff;
    diff = {1'b0, load_row} - {1'b0, commit_row};
    if (diff == '0) begin
      return full ? AgeBits'(Rows) : '0;
    end
    return diff[RowBits] ? AgeBits'(diff + (RowBits + 1)'(Rows)) : AgeBits'(diff);
  endfunction

  // A producer at (row, slot) that is d rows older than a load whose row is
  // l rows from the commit row is in flight when d <= l, it is at or after
  // the commit slot in the commit row, and its row still holds the slot.
  // The load's row is the tail, so l is the number of rows in flight U and
  // the producer's age (p - c) mod R is l - d. The test is therefore the
  // same as (p - c) mod R < U, with the same commit slot and length checks.
  function automatic logic in_flight(logic [RowBits-1:0] distance, logic [AgeBits-1:0] age,
                                     logic [SlotBits-1:0] slot, logic [CountBits-1:0] commit_slot,
                                     logic [CountBits-1:0] row_len);
    return (AgeBits'(distance) <= age) && (AgeBits'(distance) != age || CountBits'(slot) >= commit_slot)
        && CountBits'(slot) < row_len;
  endfunction

  // LOOKUP
  // The oldest ld with a destination or fld of the group entering R1 is
  // found from the words themselves, because the predictor's tables are
  // read at this edge.
  logic                load_found;
  logic [SlotBits-1:0] load_found_slot;
  logic                load_valid_q;
  logic [SlotBits-1:0] load_slot_q;
  logic                no_bypass_q;  // set by a mismatch until the refetched group enters R1
  logic                r1_no_bypass_q;

  always_comb begin
    load_found      = 1'b0;
    load_found_slot = '0;
    lookup_pc_o     = '0;
    for (int i = W - 1; i >= 0; i--) begin
      logic [         6:0] opcode;
      logic [         2:0] funct3;
      logic [ArchBits-1:0] rd;  // narrow builds read only the low bits, as the decoder does
      logic                eligible;
      opcode = incoming_i.slot[i].insn[6:0];
      funct3 = incoming_i.slot[i].insn[14:12];
      rd = incoming_i.slot[i].insn[7+:ArchBits];
      eligible = (funct3 == 3'b011) & (((opcode == 7'b0000011) & (rd != '0)) | (opcode == 7'b0000111));
      if (incoming_i.slot[i].valid && eligible) begin
        load_found      = 1'b1;
        load_found_slot = SlotBits'(i);
        lookup_pc_o     = incoming_i.slot[i].pc;
      end
    end
  end

  assign lookup_o         = r1_load_i & ~kill_i;
  assign lookup_first_o   = lookup_o & no_bypass_q;
  assign lookup_load_o    = load_found;
  assign lookup_history_o = incoming_i.history;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_bypass_q    <= 1'b0;
      r1_no_bypass_q <= 1'b0;
      load_valid_q   <= 1'b0;
      load_slot_q    <= '0;
    end else begin
      // A later recovery of another kind cancels the flag, so the mark
      // lands only on the group refetched after the mismatch.
      if (mismatch_i) begin
        no_bypass_q <= 1'b1;
      end else if (kill_i || r1_load_i) begin
        no_bypass_q <= 1'b0;
      end
      if (r1_load_i) begin
        r1_no_bypass_q <= no_bypass_q;
        load_valid_q   <= load_found;
        load_slot_q    <= load_found_slot;
      end
    end
  end

  // R1 LOAD
  logic load_fp;
  logic predicted;

  always_comb begin
    load_fp = 1'b0;
    for (int i = 0; i < W; i++) begin
      load_fp |= (load_slot_q == SlotBits'(i)) & (dec_i[i].mem == RmrMemFld);
    end
  end

  assign predicted = Cfg.MemByp & load_valid_q & pred_valid_i & pred_confident_i & ~r1_no_bypass_q;

  // VALUES OF THE GROUP IN R2
  // A store's data or a load's result, kept for a producer in the last group
  logic [W-1:0][PregBits-1:0] value_now;
  logic [W-1:0]               zero_now;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      value_now[i] = r2_group_i.slot[i].mem inside {RmrLogMemStore, RmrLogMemStoreOther}
                   ? store_data_i[i] : dest_preg_i[i];
      zero_now[i] = ~r2_group_i.slot[i].value_fp & (value_now[i] == '0);
    end
  end

  // R1 PRODUCER
  // The distance row places the producer: 0 in this group, 1 with a group
  // in R2 in the group completing R2, otherwise in the log. The row select
  // comes last from the predictor, so every slot of the row read is checked
  // before the slot select.
  logic [  RowBits-1:0] distance;
  logic [ SlotBits-1:0] slot;
  logic                 same_group;
  logic                 last_group;
  logic                 same_ok;
  logic                 same_zero;
  logic                 last_ok;
  logic                 last_zero;
  logic                 log_ok;
  logic                 log_zero;
  logic [ PregBits-1:0] log_value;
  logic [CountBits-1:0] log_len;
  logic [  AgeBits-1:0] r1_age;
  logic [        W-1:0] kind_ok;
  logic [        W-1:0] kind_zero;

  assign distance   = RowBits'(pred_info_i.dist_row);
  assign slot       = pred_info_i.dist_slot;
  assign same_group = distance == '0;
  assign last_group = ~same_group & r2_valid_i & (distance == RowBits'(1));
  assign r1_age     = load_age(r1_row_i, commit_row_i, r2_valid_i | ~row_avail_i);

  always_comb begin
    rmr_mem_e store_kind;
    logic     entry_ok;

    for (int k = 0; k < W; k++) begin
      kind_ok[k] = (prod_entry_i[k].mem inside {RmrLogMemLoad, RmrLogMemStore})
                 & (prod_entry_i[k].rd_fp == load_fp);
      kind_zero[k] = ~prod_entry_i[k].rd_fp & (prod_entry_i[k].new_preg == '0);
    end

    store_kind = load_fp ? RmrMemFsd : RmrMemSd;
    same_ok    = 1'b0;
    same_zero  = 1'b0;
    last_ok    = 1'b0;
    last_zero  = 1'b0;
    entry_ok   = 1'b0;
    log_zero   = 1'b0;
    log_value  = '0;
    for (int k = 0; k < W; k++) begin
      if (slot == SlotBits'(k)) begin
        same_ok = dec_i[k].valid & (dec_i[k].mem == store_kind) & (SlotBits'(k) < load_slot_q);
        same_zero = value_zero_i[k];
        last_ok = r2_group_i.slot[k].valid
                & (r2_group_i.slot[k].mem inside {RmrLogMemLoad, RmrLogMemStore})
                & (r2_group_i.slot[k].value_fp == load_fp);
        last_zero = value_zero_early_i[k];
        entry_ok = kind_ok[k];
        log_zero = kind_zero[k];
        log_value = prod_entry_i[k].new_preg;
      end
    end

    log_len = '0;
    for (int row = 0; row < Rows; row++) begin
      log_len |= row_len_i[row] & {CountBits{pred_row_i == RowBits'(row)}};
    end

    log_ok = entry_ok & in_flight(distance, r1_age, slot, commit_slot_i, log_len);
  end

  // R1 RESULT
  // A bypass of p0 needs no port, and neither do the moves that read it.
  logic found;
  logic zero;
  logic take;

  always_comb begin
    found               = same_group ? same_ok : last_group ? last_ok : log_ok;
    zero                = same_group ? same_zero : last_group ? last_zero : log_zero;
    // The port test comes last from the roots of the moves below the load
    take                = (predicted & found & zero) | (predicted & found & fits_i);

    byp_o               = '0;
    byp_o.elim          = take;
    byp_o.share         = take & ~zero;
    byp_o.slot          = load_slot_q;
    byp_o.zero          = zero;
    byp_o.outside       = ~same_group;
    byp_o.last_value    = last_group;
    byp_o.distance      = distance;
    byp_o.prod_row      = pred_row_i;
    byp_o.prod_slot     = slot;
    byp_o.predicted     = predicted;
    byp_o.ports         = predicted & found & ~zero & ~fits_i;
    byp_o.pred          = pred_valid_i ? pred_info_i : '0;
    byp_o.pred.lookup   = Cfg.MemByp & pred_valid_i;
    byp_o.pred.mismatch = Cfg.MemByp & r1_no_bypass_q;

    if (same_group) begin
      for (int k = 0; k < W; k++) begin
        if (slot == SlotBits'(k)) begin
          byp_o.value.link     = value_link_i[k];
          byp_o.value.last     = value_last_i[k];
          byp_o.value.slot     = value_slot_i[k];
          byp_o.value.map_preg = value_map_preg_i[k];
        end
      end
    end else if (last_group) begin
      byp_o.value.slot = slot;
    end else begin
      byp_o.value.map_preg = log_value;
    end

    for (int i = 0; i < W; i++) begin
      predicted_o[i] = predicted & (load_slot_q == SlotBits'(i));
      bypass_o[i]    = take & (load_slot_q == SlotBits'(i));
    end
  end

  assign take_o = take;

  // R2 FLIGHT TEST
  // The test is made a cycle ahead on the next state of the commit position
  // and the rows, and registered, so the offers of R2 leave their flops
  // settled. The load's row is the tail, so its age is the number of rows in
  // flight.
  // R2 holds either its own bypass or R1's in the next cycle, and the advance
  // settles late, so both are tested and the advance selects between them.
  logic [CountBits-1:0] held_len;
  logic [CountBits-1:0] taken_len;
  logic                 held_in_flight;
  logic                 taken_in_flight;
  logic                 in_flight_q;

  always_comb begin
    held_len  = '0;
    taken_len = '0;
    for (int row = 0; row < Rows; row++) begin
      held_len |= row_len_next_i[row] & {CountBits{r2_byp_i.prod_row == RowBits'(row)}};
      taken_len |= row_len_next_i[row] & {CountBits{byp_o.prod_row == RowBits'(row)}};
    end
    held_in_flight = in_flight(RowBits'(r2_byp_i.distance), rows_used_next_i, r2_byp_i.prod_slot,
                               commit_slot_next_i, held_len);
    taken_in_flight = in_flight(RowBits'(byp_o.distance), rows_used_next_i, byp_o.prod_slot,
                                commit_slot_next_i, taken_len);
  end

  // The failure itself is registered too, with the valid bit R2 has next, because every offer
  // of R2 reads it first.
  logic r2_valid_next;
  logic flight_fail_q;

  assign r2_valid_next = ~kill_i & (r1_advance_i | (r2_valid_i & ~r2_complete_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q   <= 1'b0;
      flight_fail_q <= 1'b0;
    end else begin
      in_flight_q   <= r1_advance_i ? taken_in_flight : held_in_flight;
      flight_fail_q <= r2_valid_next & (r1_advance_i ? byp_o.elim & byp_o.outside & ~taken_in_flight
                                                     : r2_byp_i.elim & r2_byp_i.outside
                                                       & ~held_in_flight);
    end
  end

  assign r2_flight_fail_o = flight_fail_q;

  assign r2_in_flight_o = in_flight_q;

  // R2 VALUE
  logic [W-1:0][PregBits-1:0] last_value_q;

  always_ff @(posedge clk_i) begin
    if (r2_complete_i) begin
      last_value_q <= value_now;
    end
  end

  // Only a value allocated in the group moves with the declines
  logic [PregBits-1:0] value_outside;

  always_comb begin
    value_outside = r2_byp_i.value.map_preg & {PregBits{r2_byp_i.pick_map}};
    for (int k = 0; k < W; k++) begin
      byp_here_o[k] = r2_byp_i.elim & (r2_byp_i.slot == SlotBits'(k));
      value_outside = value_outside
                    | (last_preg_i[k] & {PregBits{r2_byp_i.pick_last[k]}})
                    | (last_value_q[k] & {PregBits{r2_byp_i.pick_stored[k]}});
    end
  end

  assign value_outside_o = value_outside;

  assign byp_zero_o = r2_byp_i.zero;

  // Only the kinds and classes of R2, and the producer of its bypass, are read here.
  logic unused_fields;
  assign unused_fields = ^{r2_group_i, r2_byp_i, prod_entry_i, incoming_i, r2_row_i};

  // ASSERTIONS
  // The registered flight test equals the test on the state of this cycle
  logic [CountBits-1:0] r2_len;

  always_comb begin
    r2_len = '0;
    for (int row = 0; row < Rows; row++) begin
      r2_len |= row_len_i[row] & {CountBits{r2_byp_i.prod_row == RowBits'(row)}};
    end
  end

  a_flight_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r2_valid_i && r2_byp_i.elim && r2_byp_i.outside
    |-> in_flight_q == in_flight(
      RowBits'(r2_byp_i.distance),
      load_age(
          r2_row_i, commit_row_i, ~row_avail_i
      ),
      r2_byp_i.prod_slot,
      commit_slot_i,
      r2_len
  ))
  else $error("flight test made a cycle ahead differs from this cycle's");

  // The early p0 test of R2's value registers equals the test on the registers themselves
  for (genvar k = 0; k < W; k++) begin : gen_zero_checks
    a_value_zero_early :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      r2_complete_i && r2_group_i.slot[k].valid |-> value_zero_early_i[k] == zero_now[k])
    else $error("early p0 test of the value register of slot %0d differs from the register", k);
  end

  a_no_bypass_after_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mismatch_i |=> no_bypass_q)
  else $error("mismatch did not block the next bypass");

  a_no_bypass_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i && !mismatch_i |=> !no_bypass_q)
  else $error("recovery of another kind kept the no-bypass flag");

  a_lookup_with_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_o && lookup_load_o |=> load_valid_q && dec_i[load_slot_q].valid)
  else $error("looked-up load is not in R1");

  logic [3*W:0] value_picks;
  assign value_picks = {
    r2_byp_i.pick_last, r2_byp_i.pick_stored, r2_byp_i.pick_slot, r2_byp_i.pick_map
  };

  a_value_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r2_valid_i && r2_byp_i.elim |-> $onehot0(
      value_picks
  ))
  else $error("value register picked from more than one source");

  a_byp_here_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(byp_here_o))
  else $error("more than one bypassed slot");

endmodule
