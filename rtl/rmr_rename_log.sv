// Rename log of one row per ROB row, with row allocation and lengths.
module rmr_rename_log
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg          = RmrCfgDefault,
    parameter  type         log_entry_t  = logic,
    parameter  type         pred_info_t  = logic,
    localparam int unsigned W            = Cfg.Width,
    localparam int unsigned RowBits      = rmr_row_bits(Cfg),
    localparam int unsigned CountBits    = rmr_count_bits(Cfg),
    localparam int unsigned RowCountBits = rmr_row_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          alloc_i,
    input  logic       [   CountBits-1:0] alloc_len_i,
    input  log_entry_t [           W-1:0] alloc_entry_i,
    input  pred_info_t                    alloc_pred_i,
    output logic       [     RowBits-1:0] tail_row_o,
    output logic                          row_avail_o,
    output logic       [RowCountBits-1:0] rows_used_o,
    output logic       [RowCountBits-1:0] rows_used_next_o,

    input  logic                              commit_i,
    input  logic         [     CountBits-1:0] commit_count_i,
    output logic         [       RowBits-1:0] commit_row_o,
    output logic         [     CountBits-1:0] commit_slot_o,
    output logic         [     CountBits-1:0] commit_slot_next_o,
    output logic         [Cfg.SeqRowBits-1:0] commit_seq_row_o,
    output rmr_log_mem_e [             W-1:0] commit_mem_o,

    input  logic       [RowBits-1:0] c1_row_i,
    output log_entry_t [      W-1:0] c1_entry_o,
    output pred_info_t               c1_pred_o,

    input  logic       [RowBits-1:0] prod_row_i,
    output log_entry_t [      W-1:0] prod_entry_o,

    input  logic       [    RowBits-1:0]                walk_row_i,
    input  logic       [    RowBits-1:0]                walk_row_next_i,
    output log_entry_t [          W-1:0]                walk_entry_o,
    output log_entry_t [          W-1:0]                walk_entry_next_o,
    output logic       [Cfg.RobRows-1:0][CountBits-1:0] row_len_o,
    output logic       [Cfg.RobRows-1:0][CountBits-1:0] row_len_next_o,
    output logic       [Cfg.RobRows-1:0]                row_share_o,

    input logic                 cut_i,
    input logic [  RowBits-1:0] cut_row_i,
    input logic [CountBits-1:0] cut_len_i
);

  localparam int unsigned Rows = Cfg.RobRows;
  localparam bit Sharing = rmr_sharing(Cfg);
  localparam int unsigned PregBits = rmr_preg_bits(Cfg);
  localparam int unsigned ArchBits = rmr_arch_bits(Cfg);
  localparam int unsigned SlotBits = rmr_slot_bits(Cfg);
  localparam int unsigned DistBits = rmr_dist_bits(Cfg);

  // STORED FORMS
  // A slot keeps one bit of memory kind and no share flag. A narrower store has no
  // destination, so it is marked in bit 0 of its rd field.
  typedef struct packed {
    logic                rd_valid;
    logic                rd_fp;
    logic [ArchBits-1:0] rd;        // bit 0 marks a narrower store without rd_valid
    logic                alloc;
    logic                wide_mem;  // ld with a destination, fld, sd or fsd
    logic [PregBits-1:0] new_preg;
    logic [PregBits-1:0] old_preg;
  } slot_entry_t;

  // A group that was not looked up keeps the provider code none.
  typedef struct packed {
    rmr_provider_e       provider;
    logic [1:0]          conf;
    logic [DistBits-1:0] dist_row;
    logic [SlotBits-1:0] dist_slot;
    logic                mismatch;
  } row_pred_t;

  // A destination mapped without an allocation is a share unless it is integer p0, which is
  // never shared. Every FP register counts, because the FP file has no zero register.
  function automatic logic made_share(logic rd_valid, logic rd_fp, logic alloc,
                                      logic [PregBits-1:0] new_preg);
    return Sharing && rd_valid && !alloc && (rd_fp || new_preg != '0);
  endfunction

  function automatic rmr_log_mem_e mem_kind(logic rd_valid, logic marked, logic wide_mem);
    if (!Cfg.MemByp) return RmrLogMemNone;
    if (wide_mem) return rd_valid ? RmrLogMemLoad : RmrLogMemStore;
    if (!rd_valid && marked) return RmrLogMemStoreOther;
    return RmrLogMemNone;
  endfunction

  function automatic log_entry_t unpack_entry(slot_entry_t stored);
    log_entry_t entry;
    entry          = '0;
    entry.rd_valid = stored.rd_valid;
    entry.rd_fp    = stored.rd_fp;
    entry.rd       = stored.rd;
    entry.alloc    = stored.alloc;
    entry.share    = made_share(stored.rd_valid, stored.rd_fp, stored.alloc, stored.new_preg);
    entry.new_preg = stored.new_preg;
    entry.old_preg = stored.old_preg;
    entry.mem      = mem_kind(stored.rd_valid, stored.rd[0], stored.wide_mem);
    return entry;
  endfunction

  function automatic row_pred_t pack_pred(pred_info_t info);
    row_pred_t stored;
    stored.provider  = info.lookup ? info.provider : RmrProviderNone;
    stored.conf      = info.conf;
    stored.dist_row  = info.dist_row;
    stored.dist_slot = info.dist_slot;
    stored.mismatch  = info.mismatch;
    return stored;
  endfunction

  function automatic pred_info_t unpack_pred(row_pred_t stored);
    pred_info_t info;
    info           = '0;
    info.lookup    = stored.provider != RmrProviderNone;
    info.provider  = info.lookup ? stored.provider : RmrProviderBase;
    info.conf      = stored.conf;
    info.dist_row  = stored.dist_row;
    info.dist_slot = stored.dist_slot;
    info.mismatch  = stored.mismatch;
    return info;
  endfunction

  function automatic logic [RowBits-1:0] next_row(logic [RowBits-1:0] row);
    return (row == RowBits'(Rows - 1)) ? '0 : row + 1'b1;
  endfunction

  // STATE
  slot_entry_t [Rows-1:0][W-1:0] entry_q;  // data, not reset
  row_pred_t [Rows-1:0] pred_q;  // data, not reset
  logic [Rows-1:0][CountBits-1:0] len_q;
  logic [Rows-1:0][CountBits-1:0] len_d;
  logic [RowBits-1:0] tail_q;
  logic [RowBits-1:0] commit_row_q;
  logic [CountBits-1:0] commit_slot_q;
  logic [RowCountBits-1:0] in_flight_q;  // 0 to Rows, so a full log is told from an empty one

  logic [RowBits-1:0] tail_d;
  logic [RowBits-1:0] commit_row_d;
  logic [CountBits-1:0] commit_slot_d;
  logic [RowCountBits-1:0] in_flight_d;

  // COMMIT POSITION
  logic [CountBits-1:0] commit_len;
  logic [CountBits:0] commit_end;  // slot after this cycle's commit
  logic commit_done;

  assign commit_end  = {1'b0, commit_slot_q} + (commit_i ? {1'b0, commit_count_i} : '0);
  assign commit_done = commit_i && (commit_end == {1'b0, commit_len});

  // CUT
  logic [  RowBits:0] cut_offset;
  logic [RowBits-1:0] cut_age;  // rows from the commit row to the cut row
  logic               cut_keeps;
  logic               cut_frees;
  logic               commit_row_free;

  assign cut_offset = {1'b0, cut_row_i} - {1'b0, commit_row_q};
  assign cut_age = cut_offset[RowBits] ? RowBits'(cut_offset + (RowBits + 1)'(Rows))
      : cut_offset[RowBits-1:0];
  assign cut_keeps = cut_len_i != '0;

  // The commit row is also freed when the cut leaves no slot of it uncommitted. Commit
  // never runs past a kept slot, so this cycle's commit is counted before the test.
  assign cut_frees = cut_i && cut_keeps && (cut_row_i == commit_row_q)
      && (commit_end >= {1'b0, cut_len_i});
  assign commit_row_free = commit_done || cut_frees;

  // NEXT STATE
  always_comb begin
    commit_row_d  = commit_row_q;
    commit_slot_d = commit_end[CountBits-1:0];
    if (commit_row_free) begin
      commit_row_d  = next_row(commit_row_q);
      commit_slot_d = '0;
    end

    tail_d      = tail_q;
    in_flight_d = in_flight_q - RowCountBits'(commit_done);
    if (cut_i) begin
      tail_d = cut_keeps ? next_row(cut_row_i) : cut_row_i;
      in_flight_d = RowCountBits'(cut_age) + RowCountBits'(cut_keeps)
          - RowCountBits'(commit_row_free);
    end else if (alloc_i) begin
      tail_d      = next_row(tail_q);
      in_flight_d = in_flight_q + 1'b1 - RowCountBits'(commit_done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q        <= '0;
      commit_row_q  <= '0;
      commit_slot_q <= '0;
      in_flight_q   <= '0;
    end else begin
      tail_q        <= tail_d;
      commit_row_q  <= commit_row_d;
      commit_slot_q <= commit_slot_d;
      in_flight_q   <= in_flight_d;
    end
  end

  // COMMIT SEQUENCE ROW
  if (Cfg.MemByp) begin : g_seq
    logic [Cfg.SeqRowBits-1:0] seq_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        seq_row_q <= '0;
      end else if (commit_row_free) begin
        seq_row_q <= seq_row_q + 1'b1;
      end
    end

    assign commit_seq_row_o = seq_row_q;
  end else begin : g_no_seq
    assign commit_seq_row_o = '0;
  end

  // ROWS
  slot_entry_t [W-1:0] alloc_kept;
  row_pred_t           alloc_pred;
  logic                alloc_share;  // the group makes a share

  // Builds without bypass keep no memory kind. The fields are masked at the write, so their
  // storage has no load and is removed by synthesis.
  always_comb begin
    alloc_share = 1'b0;
    for (int i = 0; i < W; i++) begin
      logic narrow_store;
      narrow_store = Cfg.MemByp && alloc_entry_i[i].mem == RmrLogMemStoreOther;
      alloc_kept[i].rd_valid = alloc_entry_i[i].rd_valid;
      alloc_kept[i].rd_fp = alloc_entry_i[i].rd_fp;
      alloc_kept[i].rd = alloc_entry_i[i].rd_valid ? alloc_entry_i[i].rd : ArchBits'(narrow_store);
      alloc_kept[i].alloc = alloc_entry_i[i].alloc;
      alloc_kept[i].wide_mem = Cfg.MemByp
          && alloc_entry_i[i].mem inside {RmrLogMemLoad, RmrLogMemStore};
      alloc_kept[i].new_preg = alloc_entry_i[i].new_preg;
      alloc_kept[i].old_preg = alloc_entry_i[i].old_preg;
      alloc_share |= Sharing && alloc_entry_i[i].share;
    end
  end

  assign alloc_pred = pack_pred(alloc_pred_i);

  if (!Cfg.MemByp) begin : g_no_pred_input
    logic unused_pred;
    assign unused_pred = ^alloc_pred;
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    logic alloc_here;
    logic cut_here;

    assign alloc_here = alloc_i && (tail_q == RowBits'(row));
    assign cut_here   = cut_i && (cut_row_i == RowBits'(row));

    always_comb begin
      len_d[row] = len_q[row];
      if (alloc_here) begin
        len_d[row] = alloc_len_i;
      end else if (cut_here) begin
        len_d[row] = cut_len_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        len_q[row] <= '0;
      end else begin
        len_q[row] <= len_d[row];
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        entry_q[row] <= alloc_kept;
      end
    end

    if (Sharing) begin : g_share
      logic share_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          share_q <= 1'b0;
        end else if (alloc_here) begin
          share_q <= alloc_share;
        end
      end

      assign row_share_o[row] = share_q;
    end else begin : g_no_share
      assign row_share_o[row] = 1'b0;
    end

    if (Cfg.MemByp) begin : g_pred
      always_ff @(posedge clk_i) begin
        if (alloc_here) begin
          pred_q[row] <= alloc_pred;
        end
      end
    end else begin : g_no_pred
      assign pred_q[row] = '0;
    end
  end

  // OUTPUTS
  assign tail_row_o         = tail_q;
  assign row_avail_o        = in_flight_q != RowCountBits'(Rows);
  assign rows_used_o        = in_flight_q;
  assign commit_row_o       = commit_row_q;
  assign commit_slot_o      = commit_slot_q;
  assign row_len_o          = len_q;

  // Next state, for the flight test that R2 registers a cycle ahead
  assign rows_used_next_o   = in_flight_d;
  assign commit_slot_next_o = commit_slot_d;
  assign row_len_next_o     = len_d;

  // READS
  // The reads are AND-OR selects, so an index past the last row reads zero instead of an
  // undefined value when the row count is no power of two.
  logic        [W-1:0] commit_rd_valid;
  logic        [W-1:0] commit_marked;
  logic        [W-1:0] commit_wide;
  slot_entry_t [W-1:0] c1_stored;
  row_pred_t           c1_pred_stored;
  slot_entry_t [W-1:0] prod_stored;
  slot_entry_t [W-1:0] walk_stored;

  // Commit row and C1
  // Commit takes only the memory kinds of its row in the cycle it is accepted, to choose the
  // load and the store it trains.
  always_comb begin
    commit_len      = '0;
    commit_rd_valid = '0;
    commit_marked   = '0;
    commit_wide     = '0;
    c1_stored       = '0;
    c1_pred_stored  = '0;
    for (int row = 0; row < Rows; row++) begin
      commit_len |= len_q[row] & {CountBits{commit_row_q == RowBits'(row)}};
      for (int i = 0; i < W; i++) begin
        commit_rd_valid[i] |= entry_q[row][i].rd_valid & (commit_row_q == RowBits'(row));
        commit_marked[i] |= entry_q[row][i].rd[0] & (commit_row_q == RowBits'(row));
        commit_wide[i] |= entry_q[row][i].wide_mem & (commit_row_q == RowBits'(row));
      end
      c1_stored |= entry_q[row] & {$bits(entry_q[row]) {c1_row_i == RowBits'(row)}};
      c1_pred_stored |= pred_q[row] & {$bits(pred_q[row]) {c1_row_i == RowBits'(row)}};
    end
    for (int i = 0; i < W; i++) begin
      commit_mem_o[i] = mem_kind(commit_rd_valid[i], commit_marked[i], commit_wide[i]);
      c1_entry_o[i]   = unpack_entry(c1_stored[i]);
    end
    c1_pred_o = Cfg.MemByp ? unpack_pred(c1_pred_stored) : '0;
  end

  // Producer row for R1, read whole because R2 picks the slot late
  always_comb begin
    prod_stored = '0;
    if (Cfg.MemByp) begin
      for (int row = 0; row < Rows; row++) begin
        prod_stored |= entry_q[row] & {$bits(entry_q[row]) {prod_row_i == RowBits'(row)}};
      end
    end
    for (int i = 0; i < W; i++) begin
      prod_entry_o[i] = Cfg.MemByp ? unpack_entry(prod_stored[i]) : '0;
    end
  end

  // The walk's row is read a cycle ahead into a register, to keep the row select off the paths
  // of the undo and of the buffer's decrements. No row is written in the cycle before a walk
  // reads it, because the pipeline is empty from the restore on.
  log_entry_t [W-1:0] walk_entry_q;  // data, not reset
  log_entry_t [W-1:0] walk_entry_d;

  always_comb begin
    walk_stored = '0;
    for (int row = 0; row < Rows; row++) begin
      walk_stored |= entry_q[row] & {$bits(entry_q[row]) {walk_row_next_i == RowBits'(row)}};
    end
    for (int i = 0; i < W; i++) begin
      walk_entry_d[i] = unpack_entry(walk_stored[i]);
    end
  end

  logic [RowBits-1:0] walk_row_read_q;  // the row held in walk_entry_q

  always_ff @(posedge clk_i) begin
    walk_entry_q    <= walk_entry_d;
    walk_row_read_q <= walk_row_next_i;
  end

  assign walk_entry_o      = walk_entry_q;
  assign walk_entry_next_o = walk_entry_d;

  // ASSERTIONS
  a_walk_row_read_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> walk_row_i == walk_row_read_q)
  else $error("walk row %0d was not read a cycle ahead", walk_row_i);

  logic [RowBits:0] tail_sum;  // commit row plus rows in flight, before the wrap

  assign tail_sum = {1'b0, commit_row_q} + (RowBits + 1)'(in_flight_q);

  a_pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, tail_q} < (RowBits + 1)'(Rows) && {1'b0, commit_row_q} < (RowBits + 1)'(Rows)
        && in_flight_q <= RowCountBits'(Rows));

  a_tail_follows_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((tail_sum >= (RowBits + 1)'(Rows)) ? tail_sum - (RowBits + 1)'(Rows) : tail_sum)
        == {1'b0, tail_q});

  a_commit_slot_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (in_flight_q == '0) ? (commit_slot_q == '0) : (commit_slot_q < commit_len));

  a_alloc_row_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_i || row_avail_o);

  a_alloc_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i || (alloc_len_i != '0 && alloc_len_i <= CountBits'(W)));

  a_alloc_cut_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_i && cut_i));

  a_commit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !commit_i || (commit_count_i != '0 && commit_count_i <= CountBits'(W)));

  a_commit_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_i || in_flight_q != '0);

  a_commit_within_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !commit_i || commit_end <= {1'b0, commit_len});

  a_cut_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cut_i || ({1'b0, cut_row_i} < (RowBits + 1)'(Rows) && RowCountBits'(cut_age) < in_flight_q));

  a_cut_shortens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cut_i || cut_len_i <= len_q[cut_row_i]);

  a_commit_kept_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(cut_i && commit_i && cut_row_i == commit_row_q) || commit_end <= {1'b0, cut_len_i});

  a_empty_cut_at_row_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(cut_i && !cut_keeps && cut_row_i == commit_row_q) || commit_slot_q == '0);

  for (genvar i = 0; i < W; i++) begin : g_check
    a_share_in_group :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || !alloc_entry_i[i].share || (Sharing && CountBits'(i) < alloc_len_i));

    a_share_no_alloc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || !alloc_entry_i[i].share
          || (alloc_entry_i[i].rd_valid && !alloc_entry_i[i].alloc));

    // Readers of the log gate on these fields, so a store's data register in new_preg is
    // never taken for a mapping.
    a_store_no_mapping :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || !(alloc_entry_i[i].mem inside {RmrLogMemStore, RmrLogMemStoreOther})
          || (!alloc_entry_i[i].rd_valid && !alloc_entry_i[i].alloc && !alloc_entry_i[i].share
              && alloc_entry_i[i].old_preg == '0));

    a_mem_only_with_bypass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || Cfg.MemByp || alloc_entry_i[i].mem == RmrLogMemNone);

    // The share flag is not stored, so the rule that rebuilds it must hold at every write.
    a_share_rebuilt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || (Sharing && alloc_entry_i[i].share) == made_share(
        alloc_entry_i[i].rd_valid,
        alloc_entry_i[i].rd_fp,
        alloc_entry_i[i].alloc,
        alloc_entry_i[i].new_preg
    ))
    else
      $error(
          "slot %0d: share flag %0d does not follow from its mapping", i, alloc_entry_i[i].share
      );

    a_narrow_store_no_rd :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !alloc_i || alloc_entry_i[i].rd_valid || alloc_entry_i[i].rd == '0);
  end

  a_lookup_provider :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(alloc_i && Cfg.MemByp && alloc_pred_i.lookup) || alloc_pred_i.provider != RmrProviderNone);

endmodule
