// Circular free list with a six-register window and head snapshots.
module rmr_free_list
  import rmr_pkg::*;
#(
  parameter rmr_cfg_t    Cfg       = RmrCfgDefault,
  parameter int unsigned Entries   = 223,
  parameter int unsigned FirstFree = 1,
  parameter int unsigned InitCount = 223,
  localparam int unsigned W             = Cfg.Width,
  localparam int unsigned PregBits      = rmr_preg_bits(Cfg),
  localparam int unsigned CountBits     = rmr_count_bits(Cfg),
  localparam int unsigned SnapBits      = rmr_snap_bits(Cfg),
  localparam int unsigned FreeCountBits = rmr_free_count_bits(Cfg)
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  output logic [W-1:0][PregBits-1:0] window_o,
  output logic [CountBits-1:0]       window_count_o,
  input  logic [CountBits-1:0]       pop_count_i,

  input  logic                       snap_capture_i,
  input  logic [SnapBits-1:0]        snap_id_i,
  input  logic [CountBits-1:0]       snap_pops_i,
  input  logic                       restore_i,
  input  logic [SnapBits-1:0]        restore_id_i,
  input  logic [CountBits-1:0]       return_count_i,
  input  logic                       copy_i,

  input  logic [W-1:0]               release_valid_i,
  input  logic [W-1:0][PregBits-1:0] release_preg_i,
  input  logic [CountBits-1:0]       commit_pops_i,

  output logic [FreeCountBits-1:0]   free_count_o
);

  localparam int unsigned IndexBits = rmr_bits(Entries);
  localparam int unsigned Offsets = 2 * W;
  localparam int unsigned WindowInit = (InitCount < W) ? InitCount : W;

  typedef logic [IndexBits:0] span_t;  // distances up to 2 * Entries - 1

  typedef struct packed {
    logic                 wrap;
    logic [IndexBits-1:0] index;
  } ptr_t;

  localparam ptr_t TailInit = '{
      wrap: (InitCount == Entries),
      index: IndexBits'(InitCount % Entries)
  };

  // POINTER ARITHMETIC
  function automatic ptr_t ptr_add(ptr_t ptr, span_t amount);
    span_t sum;
    ptr_t  result;
    sum = {1'b0, ptr.index} + amount;
    result.wrap = ptr.wrap;
    result.index = sum[IndexBits-1:0];
    if (sum >= span_t'(Entries)) begin
      result.wrap  = ~ptr.wrap;
      result.index = IndexBits'(sum - span_t'(Entries));
    end
    return result;
  endfunction

  function automatic ptr_t ptr_sub(ptr_t ptr, span_t amount);
    ptr_t result;
    result.wrap  = ptr.wrap;
    result.index = IndexBits'({1'b0, ptr.index} - amount);
    if ({1'b0, ptr.index} < amount) begin
      result.wrap  = ~ptr.wrap;
      result.index = IndexBits'({1'b0, ptr.index} + span_t'(Entries) - amount);
    end
    return result;
  endfunction

  // A result above Entries means that the second pointer is behind the first.
  function automatic span_t ptr_dist(ptr_t from, ptr_t to);
    if (from.wrap == to.wrap) begin
      return {1'b0, to.index} - {1'b0, from.index};
    end
    return {1'b0, to.index} + span_t'(Entries) - {1'b0, from.index};
  endfunction

  // STATE
  logic  [      Entries-1:0][ PregBits-1:0] list_q;
  logic  [            W-1:0][ PregBits-1:0] window_q;
  logic  [    CountBits-1:0]                window_count_q;
  ptr_t                                     head_q;
  ptr_t                                     tail_q;
  ptr_t                                     committed_q;
  ptr_t  [Cfg.Snapshots-1:0]                snap_head_q;

  // NETS
  // The free count comes from the pointers. A register of its own put the
  // walk's return count and the count update on one path that missed 400 MHz.
  span_t                                    free_count;
  ptr_t  [      Offsets-1:0]                head_offset;
  logic  [            W-1:0][IndexBits-1:0] read_index;
  logic  [            W-1:0][ PregBits-1:0] read_preg;
  logic  [      Offsets-1:0][ PregBits-1:0] window_source;  // window, then reads
  logic  [              W:0][CountBits-1:0] count_after_pops;
  logic  [            W-1:0][ PregBits-1:0] window_next;
  logic  [    CountBits-1:0]                window_count_next;

  logic                                     head_jump;
  ptr_t                                     jump_head;
  ptr_t                                     head_next;

  logic  [            W-1:0][CountBits-1:0] release_rank;
  logic  [    CountBits-1:0]                release_total;
  logic  [            W-1:0][ PregBits-1:0] release_packed;
  ptr_t  [              W:0]                tail_offset;
  ptr_t                                     tail_next;
  logic  [      Entries-1:0]                slot_write;
  logic  [      Entries-1:0][ PregBits-1:0] slot_data;

  // HEAD OFFSETS
  // These serve the array reads, the popped head and the snapshot head, so
  // the late pop count only selects among them.
  for (genvar j = 0; j < Offsets; j++) begin : g_head_offset
    assign head_offset[j] = ptr_add(head_q, span_t'(j));
  end

  // ARRAY READS
  // The reads continue the list past the window, so a short window fills as it
  // is popped. Entries is rarely a power of two, so the read is an AND-OR mux
  // that gives zero past the end instead of an undefined value.
  always_comb begin
    read_preg = '0;
    for (int unsigned k = 0; k < W; k++) begin
      read_index[k] = head_offset[k].index;
      for (int unsigned c = 1; c <= W; c++) begin
        if (window_count_q == CountBits'(c)) begin
          read_index[k] = head_offset[c+k].index;
        end
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (read_index[k] == IndexBits'(e)) begin
          read_preg[k] = read_preg[k] | list_q[e];
        end
      end
    end
  end

  always_comb begin
    window_source = '0;
    window_source[W-1:0] = window_q;
    for (int unsigned c = 0; c <= W; c++) begin
      if (window_count_q == CountBits'(c)) begin
        for (int unsigned k = 0; k < W; k++) begin
          window_source[c+k] = read_preg[k];
        end
      end
    end
  end

  // NEXT WINDOW
  // Only positions below the free count at the start of the cycle are valid,
  // so a register released at the end of cycle t is in the window from t + 2.
  for (genvar p = 0; p <= W; p++) begin : g_count_after_pops
    span_t left;
    assign left = free_count - span_t'(p);
    assign count_after_pops[p] = (left < span_t'(W)) ? CountBits'(left) : CountBits'(W);
  end

  always_comb begin
    window_next = window_source[W-1:0];
    window_count_next = count_after_pops[0];
    for (int unsigned p = 1; p <= W; p++) begin
      if (pop_count_i == CountBits'(p)) begin
        for (int unsigned k = 0; k < W; k++) begin
          window_next[k] = window_source[k+p];
        end
        window_count_next = count_after_pops[p];
      end
    end
    if (head_jump) begin
      window_count_next = '0;
    end
  end

  // HEAD
  assign head_jump = restore_i | copy_i | (return_count_i != '0);

  always_comb begin
    if (restore_i) begin
      jump_head = '0;
      for (int unsigned s = 0; s < Cfg.Snapshots; s++) begin
        if (restore_id_i == SnapBits'(s)) begin
          jump_head = snap_head_q[s];
        end
      end
    end else if (copy_i) begin
      jump_head = committed_q;
    end else begin
      jump_head = ptr_sub(head_q, span_t'(return_count_i));
    end
  end

  always_comb begin
    head_next = head_offset[0];
    for (int unsigned p = 1; p <= W; p++) begin
      if (pop_count_i == CountBits'(p)) begin
        head_next = head_offset[p];
      end
    end
    if (head_jump) begin
      head_next = jump_head;
    end
  end

  // RELEASES
  always_comb begin
    release_total = '0;
    for (int unsigned l = 0; l < W; l++) begin
      release_rank[l] = release_total;
      release_total   = release_total + CountBits'(release_valid_i[l]);
    end
  end

  always_comb begin
    release_packed = '0;
    for (int unsigned j = 0; j < W; j++) begin
      for (int unsigned l = 0; l < W; l++) begin
        if (release_valid_i[l] && (release_rank[l] == CountBits'(j))) begin
          release_packed[j] = release_packed[j] | release_preg_i[l];
        end
      end
    end
  end

  for (genvar j = 0; j <= W; j++) begin : g_tail_offset
    assign tail_offset[j] = ptr_add(tail_q, span_t'(j));
  end

  always_comb begin
    tail_next = tail_offset[0];
    for (int unsigned j = 1; j <= W; j++) begin
      if (release_total == CountBits'(j)) begin
        tail_next = tail_offset[j];
      end
    end
  end

  always_comb begin
    slot_write = '0;
    slot_data  = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned j = 0; j < W; j++) begin
        if ((CountBits'(j) < release_total) && (tail_offset[j].index == IndexBits'(e))) begin
          slot_write[e] = 1'b1;
          slot_data[e]  = slot_data[e] | release_packed[j];
        end
      end
    end
  end

  // FREE COUNT
  assign free_count = ptr_dist(head_q, tail_q);

  // REGISTERS
  for (genvar e = 0; e < Entries; e++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_q[e] <= (e < InitCount) ? PregBits'(FirstFree + e) : '0;
      end else if (slot_write[e]) begin
        list_q[e] <= slot_data[e];
      end
    end
  end

  for (genvar k = 0; k < W; k++) begin : g_window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[k] <= (k < WindowInit) ? PregBits'(FirstFree + k) : '0;
      end else begin
        window_q[k] <= window_next[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= CountBits'(WindowInit);
      head_q         <= '0;
      tail_q         <= TailInit;
      committed_q    <= '0;
    end else begin
      window_count_q <= window_count_next;
      head_q         <= head_next;
      tail_q         <= tail_next;
      committed_q    <= ptr_add(committed_q, span_t'(commit_pops_i));
    end
  end

  // Snapshot heads are data. Recovery never restores an id before capturing it.
  for (genvar s = 0; s < Cfg.Snapshots; s++) begin : g_snap
    always_ff @(posedge clk_i) begin
      if (snap_capture_i && (snap_id_i == SnapBits'(s))) begin
        snap_head_q[s] <= head_offset[snap_pops_i];
      end
    end
  end

  // OUTPUTS
  assign window_o       = window_q;
  assign window_count_o = window_count_q;
  assign free_count_o   = FreeCountBits'(free_count);

  // ASSERTIONS
  if (Entries < Offsets || InitCount > Entries) begin : g_bad_size
    $error("free list of %0d entries cannot hold %0d or serve %0d lanes", Entries, InitCount, W);
  end

  span_t handed_out;  // committed head to head
  span_t occupied;  // committed head to tail
  logic  jump_clash;

  assign handed_out = ptr_dist(committed_q, head_q);
  assign occupied   = ptr_dist(committed_q, tail_q);
  assign jump_clash = (restore_i && copy_i) || ((restore_i || copy_i) && return_count_i != '0);

  pop_within_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_count_i <= window_count_q);

  snap_pops_within_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snap_capture_i || snap_pops_i <= pop_count_i);

  no_pops_in_jump :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !head_jump || (pop_count_i == '0 && !snap_capture_i));

  single_jump :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !jump_clash);

  no_commit_in_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy_i || commit_pops_i == '0);

  return_within_speculation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_t'(return_count_i) <= handed_out);

  pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_q.index < IndexBits'(Entries) && tail_q.index < IndexBits'(Entries)
      && committed_q.index < IndexBits'(Entries));

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupied <= span_t'(Entries));

  committed_not_past_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handed_out <= occupied);

  window_within_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_count_q <= CountBits'(W) && span_t'(window_count_q) <= free_count);

  for (genvar k = 0; k < W; k++) begin : g_window_check
    window_matches_list :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        window_count_q <= CountBits'(k) || window_q[k] == list_q[head_offset[k].index]);
  end

endmodule
