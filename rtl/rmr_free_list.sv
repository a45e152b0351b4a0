// Circular free list in interleaved banks, with a six-register window and head snapshots.
module rmr_free_list
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg           = RmrCfgDefault,
    parameter  int unsigned Entries       = 223,
    parameter  int unsigned FirstFree     = 1,
    parameter  int unsigned InitCount     = 223,
    localparam int unsigned W             = Cfg.Width,
    localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
    localparam int unsigned CountBits     = rmr_count_bits(Cfg),
    localparam int unsigned SnapBits      = rmr_snap_bits(Cfg),
    localparam int unsigned FreeCountBits = rmr_free_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [        W-1:0][PregBits-1:0] window_o,
    output logic [CountBits-1:0]               window_count_o,
    input  logic [CountBits-1:0]               pop_count_i,     // registers the group would take
    input  logic [        W-1:0]               pop_extra_i,     // late thermometer: taken by declined shares
    input  logic                               pop_i,           // late: the group takes them

    input logic                 snap_capture_i,
    input logic [ SnapBits-1:0] snap_id_i,
    input logic [        W-1:0] snap_pops_i,  // late thermometer
    input logic                 restore_i,
    input logic [ SnapBits-1:0] restore_id_i,
    input logic [CountBits-1:0] return_count_i,
    input logic                 copy_i,

    input logic [        W-1:0]               release_valid_i,
    input logic [        W-1:0][PregBits-1:0] release_preg_i,
    input logic [CountBits-1:0]               commit_pops_i,

    output logic [FreeCountBits-1:0] free_count_o
);

  // List position p lies in bank p mod W at row p / W. The list is rounded up
  // to whole rows. At most Entries registers are ever on it, so the count and
  // not the pointers tells when it is full.
  localparam int unsigned Rows = (Entries + W - 1) / W;
  localparam int unsigned Positions = Rows * W;
  localparam int unsigned RowBits = rmr_bits(Rows);
  localparam int unsigned BankBits = rmr_bits(W);
  localparam int unsigned IndexBits = rmr_bits(Positions);
  localparam int unsigned WindowInit = (InitCount < W) ? InitCount : W;

  typedef logic [IndexBits:0] span_t;  // distances up to 2 * Positions - 1
  typedef logic [BankBits:0] offset_t;  // up to 2 * W - 1
  typedef logic [RowBits:0] row_sum_t;
  typedef logic [W-1:0][RowBits-1:0] bank_rows_t;

  typedef struct packed {
    logic                wrap;
    logic [RowBits-1:0]  row;
    logic [BankBits-1:0] bank;
  } ptr_t;

  localparam ptr_t TailInit = '{
      wrap: (InitCount == Positions),
      row: RowBits'((InitCount / W) % Rows),
      bank: BankBits'(InitCount % W)
  };

  localparam ptr_t ReadInit = '{
      wrap: 1'b0,
      row: RowBits'(WindowInit / W),
      bank: BankBits'(WindowInit % W)
  };

  // POINTER ARITHMETIC
  // A step of at most W positions crosses at most one row.
  function automatic ptr_t ptr_add(ptr_t ptr, offset_t amount);
    offset_t  sum;
    row_sum_t row;
    ptr_t     result;
    sum = offset_t'(ptr.bank) + amount;
    row = row_sum_t'(ptr.row);
    if (sum >= offset_t'(W)) begin
      sum = sum - offset_t'(W);
      row = row + row_sum_t'(1);
    end
    result.wrap = ptr.wrap;
    result.row  = RowBits'(row);
    result.bank = BankBits'(sum);
    if (row >= row_sum_t'(Rows)) begin
      result.wrap = ~ptr.wrap;
      result.row  = RowBits'(row - row_sum_t'(Rows));
    end
    return result;
  endfunction

  function automatic span_t ptr_index(logic [RowBits-1:0] row, logic [BankBits-1:0] bank);
    return span_t'(row) * span_t'(W) + span_t'(bank);
  endfunction

  // The window and the bank reads compare the free count only with counts up to 2W, so they read
  // it clipped at 2W + 1. The clipped count comes from the row and bank differences, which is
  // shallower than the full distance with its products of the rows.
  localparam int unsigned Near = 2 * W + 1;
  localparam int unsigned NearBits = rmr_bits(Near + 1);

  typedef logic [NearBits-1:0] near_t;

  function automatic near_t near_dist(ptr_t from, ptr_t to);
    logic [RowBits:0] rows_apart;
    int               near;
    rows_apart = (from.wrap == to.wrap) ? (RowBits + 1)'(to.row) - (RowBits + 1)'(from.row)
                                        : (RowBits + 1)'(to.row) + (RowBits + 1)'(Rows)
                                          - (RowBits + 1)'(from.row);
    near = int'(rows_apart[1:0]) * W + int'(to.bank) - int'(from.bank);
    return (rows_apart >= 3 || near >= Near) ? near_t'(Near) : near_t'(near);
  endfunction

  // A result above Positions means that the second pointer is behind the first.
  function automatic span_t ptr_dist(ptr_t from, ptr_t to);
    if (from.wrap == to.wrap) begin
      return ptr_index(to.row, to.bank) - ptr_index(from.row, from.bank);
    end
    return ptr_index(to.row, to.bank) + span_t'(Positions) - ptr_index(from.row, from.bank);
  endfunction

  // Rows of the W positions from a pointer on: banks below its own take the
  // next row.
  function automatic bank_rows_t bank_rows(logic [RowBits-1:0] row, logic [BankBits-1:0] bank);
    logic       [RowBits-1:0] next_row;
    bank_rows_t               rows;
    next_row = (row == RowBits'(Rows - 1)) ? '0 : row + RowBits'(1);
    for (int unsigned b = 0; b < W; b++) begin
      rows[b] = (BankBits'(b) < bank) ? next_row : row;
    end
    return rows;
  endfunction

  function automatic logic place_valid(logic [RowBits-1:0] row, logic [BankBits-1:0] bank);
    return int'(row) < Rows && int'(bank) < W;
  endfunction

  function automatic int unsigned bank_after(int unsigned bank, int unsigned step);
    return (bank + step < W) ? bank + step : bank + step - W;
  endfunction

  function automatic int unsigned bank_distance(int unsigned from, int unsigned to);
    return (to >= from) ? to - from : to + W - from;
  endfunction

  // STATE
  logic [Rows-1:0][W-1:0][PregBits-1:0] list_q;  // row, bank
  logic [2*W-1:0][PregBits-1:0] window_base_q;  // window sources past the base pops
  logic [W:0] window_skip_q;  // extra pops not yet shifted out, one-hot
  logic [CountBits-1:0] window_count_q;
  bank_rows_t read_row_q;  // past the window
  logic refill_q;  // window emptied by a jump
  ptr_t head_q;
  ptr_t tail_q;
  ptr_t committed_q;

  // NETS
  // The free count comes from the pointers. A register of its own put the
  // walk's return count and the count update on one path that missed 400 MHz.
  span_t free_count;
  near_t free_near;  // the free count clipped at 2W + 1
  ptr_t [W:0] head_offset;
  logic [W-1:0][PregBits-1:0] bank_read;
  logic [W-1:0][PregBits-1:0] read_preg;  // list order
  logic [2*W-1:0][PregBits-1:0] window_source;
  logic [W:0][CountBits-1:0] count_after_pops;
  logic [W-1:0][PregBits-1:0] window_q;
  logic [2*W-1:0][PregBits-1:0] window_base_next;
  logic [W:0] window_skip_next;
  logic [CountBits-1:0] window_count_next;
  bank_rows_t read_row;
  bank_rows_t read_row_up;
  offset_t [W-1:0] bank_offset;  // from the head
  logic [W-1:0] bank_listed;  // position below the tail
  logic [W:0][W-1:0] row_advance;
  logic [W-1:0] row_advance_next;
  bank_rows_t read_row_next;

  logic head_jump;
  logic [RowBits-1:0] row_before;
  logic back_borrow;
  ptr_t back_head;
  ptr_t restore_head;
  ptr_t jump_head;
  ptr_t head_next;
  ptr_t [Cfg.Snapshots-1:0] snap_head;
  ptr_t snap_head_d;
  logic [Cfg.Snapshots-1:0] snap_enable;

  logic [W-1:0][W:0] lanes_below;  // [l][k]: at least k valid lanes below lane l
  logic [W:0] lanes_all;  // [k]: at least k valid lanes
  logic [W-1:0] tail_bank;  // one-hot
  logic [W-1:0][W-1:0] release_bank;  // [l]: one-hot
  logic [W-1:0] bank_write;
  logic [W-1:0][PregBits-1:0] bank_data;
  bank_rows_t write_row;
  ptr_t [W:0] tail_offset;
  ptr_t tail_next;

  // HEAD OFFSETS
  // These serve the popped head and the snapshot head, so the late pop count
  // only selects among them.
  for (genvar j = 0; j <= W; j++) begin : g_head_offset
    assign head_offset[j] = ptr_add(head_q, offset_t'(j));
  end

  assign free_count = ptr_dist(head_q, tail_q);
  assign free_near  = near_dist(head_q, tail_q);

  // BANK READS
  // Each bank reads the one position it holds among the W past the window.
  // The rows are registered, so no count or pointer arithmetic comes before
  // the read. A jump empties the window, so the cycle after it reads from the
  // new head instead, and nothing is popped in that cycle.
  assign read_row   = refill_q ? bank_rows(head_q.row, head_q.bank) : read_row_q;

  always_comb begin
    bank_read = '0;
    for (int unsigned b = 0; b < W; b++) begin
      for (int unsigned r = 0; r < Rows; r++) begin
        if (read_row[b] == RowBits'(r)) begin
          bank_read[b] = bank_read[b] | list_q[r][b];
        end
      end
    end
  end

  // Position head + k lies in bank (head + k) mod W.
  always_comb begin
    read_preg = '0;
    for (int unsigned h = 0; h < W; h++) begin
      if (head_q.bank == BankBits'(h)) begin
        for (int unsigned k = 0; k < W; k++) begin
          read_preg[k] = read_preg[k] | bank_read[bank_after(h, k)];
        end
      end
    end
  end

  // WINDOW
  // A count past W shifts in nothing, as before the pops were known to stay within the window.
  always_comb begin
    window_q = '0;
    for (int unsigned d = 0; d <= W; d++) begin
      if (window_skip_q[d]) begin
        for (int unsigned k = 0; k < W; k++) begin
          window_q[k] = window_q[k] | window_base_q[k+d];
        end
      end
    end
  end

  // Source j holds list position head + j.
  always_comb begin
    for (int unsigned j = 0; j < W; j++) begin
      window_source[j]   = (window_count_q > CountBits'(j)) ? window_q[j] : read_preg[j];
      window_source[j+W] = read_preg[j];
    end
  end

  // NEXT WINDOW
  // Only positions below the free count at the start of the cycle are valid,
  // so a register released at the end of cycle t is in the window from t + 2.
  // A bank reads the next row once the next window ends past its position.
  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      read_row_up[b] = (read_row[b] == RowBits'(Rows - 1)) ? '0 : read_row[b] + RowBits'(1);
      bank_offset[b] = '0;
      for (int unsigned h = 0; h < W; h++) begin
        if (head_q.bank == BankBits'(h)) begin
          bank_offset[b] = bank_offset[b] | offset_t'(bank_distance(h, b));
        end
      end
      if (window_count_q > CountBits'(bank_offset[b])) begin
        bank_offset[b] = bank_offset[b] + offset_t'(W);
      end
    end
  end

  // The next window ends at min(p + W, free count) past the head, so the
  // free count is compared once per bank and not per pop count.
  for (genvar b = 0; b < W; b++) begin : g_bank_listed
    assign bank_listed[b] = near_t'(bank_offset[b]) < free_near;
  end

  for (genvar p = 0; p <= W; p++) begin : g_count_after_pops
    // A count below p wraps to a large distance, which takes W.
    int left;
    assign left = int'(free_near) - p;
    assign count_after_pops[p] = (left < 0 || left >= W) ? CountBits'(W) : CountBits'(left);
    // Every offset is below 2 * W.
    if (p == W) begin : g_all
      assign row_advance[p] = bank_listed;
    end else begin : g_below
      for (genvar b = 0; b < W; b++) begin : g_bank
        assign row_advance[p][b] = bank_listed[b] && bank_offset[b] < offset_t'(p + W);
      end
    end
  end

  // The base pop count is known early, and the extra count and the pop itself late. The base
  // count shifts the window sources and picks the next values for every extra count, so the late
  // inputs only select among them at the end. The extra count comes as a thermometer, whose
  // edge is the one-hot select.
  logic [2*W-1:0][ PregBits-1:0] window_shifted;  // source base count + m
  logic [    W:0][CountBits-1:0] count_popped;  // by extra count
  logic [    W:0][        W-1:0] row_advance_popped;
  ptr_t [    W:0]                head_popped;
  logic [    W:0]                extra_select;
  logic [  W+1:0]                extra_edge;

  // A total past W never comes, because the pops stay within the window.
  function automatic int unsigned pops_clipped(int unsigned base, int unsigned extra);
    return (base + extra > W) ? W : base + extra;
  endfunction

  always_comb begin
    window_shifted = '0;
    count_popped = '0;
    row_advance_popped = '0;
    head_popped = '0;
    for (int unsigned p = 0; p <= W; p++) begin
      if (pop_count_i == CountBits'(p)) begin
        for (int unsigned m = 0; m + p < 2 * W; m++) begin
          window_shifted[m] = window_shifted[m] | window_source[m+p];
        end
        for (int unsigned d = 0; d <= W; d++) begin
          count_popped[d] = count_popped[d] | count_after_pops[pops_clipped(p, d)];
          row_advance_popped[d] = row_advance_popped[d] | row_advance[pops_clipped(p, d)];
          head_popped[d] = head_popped[d] | head_offset[pops_clipped(p, d)];
        end
      end
    end
  end

  assign extra_edge = {1'b0, pop_extra_i, 1'b1};

  always_comb begin
    for (int unsigned d = 0; d <= W; d++) begin
      extra_select[d] = extra_edge[d] & ~extra_edge[d+1];
    end
  end

  logic [CountBits-1:0]               window_count_popped;
  logic [        W-1:0]               row_advance_taken;
  ptr_t                               head_taken;

  always_comb begin
    window_count_popped = '0;
    head_taken          = '0;
    for (int unsigned d = 0; d <= W; d++) begin
      if (extra_select[d]) begin
        window_count_popped = window_count_popped | count_popped[d];
        head_taken          = head_taken | head_popped[d];
      end
    end
  end

  // A bank that advances at some count also does at every larger one, so the banks that each
  // extra pop adds are read straight from the thermometer, without its edge.
  always_comb begin
    row_advance_taken = row_advance_popped[0];
    for (int unsigned d = 1; d <= W; d++) begin
      row_advance_taken = row_advance_taken
                        | (row_advance_popped[d] & ~row_advance_popped[d-1] & {W{pop_extra_i[d-1]}});
    end
  end

  // The extra pops come too late to shift the window in the cycle they are taken, so the sources
  // past the base pops are registered with the extra count, and the next cycle shifts them.
  always_comb begin
    for (int unsigned m = 0; m < 2 * W; m++) begin
      window_base_next[m] = pop_i ? window_shifted[m] : window_source[m];
    end
    window_skip_next  = pop_i ? extra_select : (W + 1)'(1);
    window_count_next = pop_i ? window_count_popped : count_after_pops[0];
    row_advance_next  = pop_i ? row_advance_taken : row_advance[0];
    if (head_jump) begin
      window_count_next = '0;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      read_row_next[b] = row_advance_next[b] ? read_row_up[b] : read_row[b];
    end
  end

  // HEAD
  assign head_jump   = restore_i | copy_i | (return_count_i != '0);

  // The walk's return count comes late, so the head steps back by a table on
  // the bank and a borrow from the row instead of an adder.
  assign row_before  = (head_q.row == '0) ? RowBits'(Rows - 1) : head_q.row - RowBits'(1);

  assign back_borrow = return_count_i > CountBits'(head_q.bank);

  always_comb begin
    back_head.bank = '0;
    for (int unsigned h = 0; h < W; h++) begin
      for (int unsigned j = 0; j <= W; j++) begin
        if (head_q.bank == BankBits'(h) && return_count_i == CountBits'(j)) begin
          back_head.bank = back_head.bank | BankBits'(bank_distance(j, h));
        end
      end
    end
    back_head.row  = back_borrow ? row_before : head_q.row;
    back_head.wrap = (back_borrow && head_q.row == '0) ? ~head_q.wrap : head_q.wrap;
  end

  always_comb begin
    restore_head = '0;
    for (int unsigned s = 0; s < Cfg.Snapshots; s++) begin
      if (restore_id_i == SnapBits'(s)) begin
        restore_head = restore_head | snap_head[s];
      end
    end
  end

  always_comb begin
    jump_head = back_head;
    if (copy_i) begin
      jump_head = committed_q;
    end
    if (restore_i) begin
      jump_head = restore_head;
    end
  end

  always_comb begin
    head_next = pop_i ? head_taken : head_q;
    if (head_jump) begin
      head_next = jump_head;
    end
  end

  // SNAPSHOT HEADS
  // Each snapshot is clocked only when it captures, so its flops need no
  // select. Recovery never restores an id before capturing it. The snapshot
  // pop count comes late as a thermometer, whose edge selects among the head
  // offsets in one AND-OR.
  logic [W+1:0] snap_edge;

  assign snap_edge = {1'b0, snap_pops_i, 1'b1};

  always_comb begin
    snap_head_d = '0;
    for (int unsigned p = 0; p <= W; p++) begin
      if (snap_edge[p] && !snap_edge[p+1]) begin
        snap_head_d = snap_head_d | head_offset[p];
      end
    end
  end

  for (genvar s = 0; s < Cfg.Snapshots; s++) begin : g_snap
    logic snap_clk;
    ptr_t snap_head_q;

    assign snap_enable[s] = snap_capture_i && (snap_id_i == SnapBits'(s));

    rmr_clock_gate u_snap_gate (
        .clk_i        (clk_i),
        .enable_i     (snap_enable[s]),
        .test_enable_i(1'b0),
        .clk_o        (snap_clk)
    );

    always_ff @(posedge snap_clk) begin
      snap_head_q <= snap_head_d;
    end

    assign snap_head[s] = snap_head_q;
  end

  // RELEASES
  // Valid lanes are packed in lane order from the tail, one to a bank. The
  // valid lanes below each lane are counted as a thermometer, whose edge and
  // the tail's bank pick the lane's bank, so no adder lies between commit's
  // releases and the writes of the list.
  always_comb begin
    logic [W:0] count;
    count    = '0;
    count[0] = 1'b1;
    for (int unsigned l = 0; l < W; l++) begin
      lanes_below[l] = count;
      for (int unsigned k = W; k > 0; k--) begin
        count[k] = count[k] | (count[k-1] & release_valid_i[l]);
      end
    end
    lanes_all = count;
  end

  always_comb begin
    for (int unsigned h = 0; h < W; h++) begin
      tail_bank[h] = tail_q.bank == BankBits'(h);
    end
    for (int unsigned l = 0; l < W; l++) begin
      release_bank[l] = '0;
      for (int unsigned h = 0; h < W; h++) begin
        for (int unsigned k = 0; k < W; k++) begin
          release_bank[l][bank_after(h, k)] |= tail_bank[h] & lanes_below[l][k]
                                               & ~lanes_below[l][k+1];
        end
      end
    end
  end

  always_comb begin
    bank_write = '0;
    bank_data  = '0;
    for (int unsigned b = 0; b < W; b++) begin
      for (int unsigned l = 0; l < W; l++) begin
        bank_write[b] = bank_write[b] | (release_valid_i[l] & release_bank[l][b]);
        bank_data[b]  = bank_data[b]
                      | (release_preg_i[l] & {PregBits{release_valid_i[l] & release_bank[l][b]}});
      end
    end
  end

  assign write_row = bank_rows(tail_q.row, tail_q.bank);

  for (genvar j = 0; j <= W; j++) begin : g_tail_offset
    assign tail_offset[j] = ptr_add(tail_q, offset_t'(j));
  end

  always_comb begin
    tail_next = '0;
    for (int unsigned j = 0; j <= W; j++) begin
      if (lanes_all[j] && (j == W || !lanes_all[j+1])) begin
        tail_next = tail_next | tail_offset[j];
      end
    end
  end

  // REGISTERS
  for (genvar r = 0; r < Rows; r++) begin : g_row
    for (genvar b = 0; b < W; b++) begin : g_bank
      localparam int unsigned Position = r * W + b;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          list_q[r][b] <= (Position < InitCount) ? PregBits'(FirstFree + Position) : '0;
        end else if (bank_write[b] && write_row[b] == RowBits'(r)) begin
          list_q[r][b] <= bank_data[b];
        end
      end
    end
  end

  for (genvar m = 0; m < 2 * W; m++) begin : g_window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_base_q[m] <= (m < WindowInit) ? PregBits'(FirstFree + m) : '0;
      end else begin
        window_base_q[m] <= window_base_next[m];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= CountBits'(WindowInit);
      window_skip_q  <= (W + 1)'(1);
      read_row_q     <= bank_rows(ReadInit.row, ReadInit.bank);
      refill_q       <= 1'b0;
      head_q         <= '0;
      tail_q         <= TailInit;
      committed_q    <= '0;
    end else begin
      window_count_q <= window_count_next;
      window_skip_q  <= window_skip_next;
      read_row_q     <= read_row_next;
      refill_q       <= head_jump;
      head_q         <= head_next;
      tail_q         <= tail_next;
      committed_q    <= ptr_add(committed_q, offset_t'(commit_pops_i));
    end
  end

  // OUTPUTS
  assign window_o       = window_q;
  assign window_count_o = window_count_q;
  assign free_count_o   = FreeCountBits'(free_count);

  // ASSERTIONS
  if (Positions < 2 * W || InitCount > Entries || Entries > Positions) begin : g_bad_size
    $error(
        "free list of %0d entries in %0d positions cannot hold %0d or serve %0d lanes",
        Entries,
        Positions,
        InitCount,
        W
    );
  end

  span_t handed_out;  // committed head to head
  span_t occupied;  // committed head to tail
  logic jump_clash;
  logic [3:0] pointer_valid;  // head, tail, committed head, restored head
  ptr_t window_end;
  bank_rows_t window_end_rows;
  logic [W-1:0] lane_taken;
  logic lanes_spread;

  assign handed_out = ptr_dist(committed_q, head_q);
  assign occupied = ptr_dist(committed_q, tail_q);
  assign jump_clash = (restore_i && copy_i) || ((restore_i || copy_i) && return_count_i != '0);
  assign pointer_valid[0] = place_valid(head_q.row, head_q.bank);
  assign pointer_valid[1] = place_valid(tail_q.row, tail_q.bank);
  assign pointer_valid[2] = place_valid(committed_q.row, committed_q.bank);
  assign pointer_valid[3] = !restore_i || place_valid(restore_head.row, restore_head.bank);
  assign window_end = ptr_add(head_q, offset_t'(window_count_q));
  assign window_end_rows = bank_rows(window_end.row, window_end.bank);

  always_comb begin
    lane_taken = '0;
    for (int unsigned l = 0; l < W; l++) begin
      if (release_valid_i[l]) begin
        lane_taken = lane_taken | release_bank[l];
      end
    end
  end

  assign lanes_spread = $countones(lane_taken) == $countones(release_valid_i);

  logic [CountBits:0] pops_total;

  assign pops_total = {1'b0, pop_count_i} + (CountBits + 1)'($countones(pop_extra_i));

  extra_pops_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop_i || (pop_extra_i & (pop_extra_i + 1'b1)) == '0);

  pop_within_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pop_i || pops_total <= {1'b0, window_count_q});

  snap_pops_within_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snap_capture_i || (pop_i && (CountBits + 1)'($countones(snap_pops_i)) <= pops_total));

  snap_pops_thermometer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snap_capture_i || (snap_pops_i & (snap_pops_i + 1'b1)) == '0);

  no_pops_in_jump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !head_jump || ((!pop_i || pops_total == '0) && !snap_capture_i));

  single_jump :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !jump_clash);

  no_commit_in_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy_i || commit_pops_i == '0);

  return_within_speculation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_t'(return_count_i) <= handed_out);

  pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &pointer_valid);

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied <= span_t'(Entries));

  committed_not_past_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handed_out <= occupied);

  for (genvar d = 1; d <= W; d++) begin : g_advance_check
    row_advance_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (row_advance_popped[d-1] & ~row_advance_popped[d]) == '0);
  end

  near_count_clipped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_near == ((free_count > span_t'(Near)) ? near_t'(Near) : near_t'(free_count)));

  window_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_count_q <= CountBits'(W) && span_t'(window_count_q) <= free_count);

  window_end_within_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_dist(window_end, tail_q) <= occupied);

  read_rows_follow_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_row == window_end_rows);

  refill_from_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refill_q || window_count_q == '0);

  for (genvar l = 0; l < W; l++) begin : g_lane_check
    release_bank_from_tail :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !release_valid_i[l] || release_bank[l]
        == W'(1) << bank_after(int'(tail_q.bank), $countones(release_valid_i & W'((1 << l) - 1))));
  end

  one_release_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_spread);

  for (genvar k = 0; k < W; k++) begin : g_window_check
    window_matches_list :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        window_count_q <= CountBits'(k)
        || window_q[k] == list_q[head_offset[k].row][head_offset[k].bank]);
  end

`ifndef SYNTHESIS
  // The window as the late pops would have shifted it in the cycle they were taken, which the
  // window taken from the sources and the extra count must equal.
  logic [W-1:0][PregBits-1:0] window_direct_q;
  logic [W-1:0][PregBits-1:0] window_direct_next;

  always_comb begin
    for (int unsigned k = 0; k < W; k++) begin
      window_direct_next[k] = window_source[k];
      if (pop_i) begin
        window_direct_next[k] = '0;
        for (int unsigned d = 0; d <= W; d++) begin
          if ($countones(pop_extra_i) == d) begin
            window_direct_next[k] = window_shifted[k+d];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < W; k++) begin
        window_direct_q[k] <= (k < WindowInit) ? PregBits'(FirstFree + k) : '0;
      end
    end else begin
      window_direct_q <= window_direct_next;
    end
  end

  window_shift_deferred :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_q == window_direct_q);
`endif

endmodule
