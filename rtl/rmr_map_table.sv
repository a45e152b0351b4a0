// Speculative map table with twelve snapshots.
module rmr_map_table
  import rmr_pkg::*;
#(
    parameter  rmr_cfg_t    Cfg      = RmrCfgDefault,
    localparam int unsigned W        = Cfg.Width,
    localparam int unsigned Ports    = 4 * W,
    localparam int unsigned PregBits = rmr_preg_bits(Cfg),
    localparam int unsigned ArchBits = rmr_arch_bits(Cfg),
    localparam int unsigned SlotBits = rmr_slot_bits(Cfg),
    localparam int unsigned SnapBits = rmr_snap_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [Ports-1:0]               read_fp_i,
    input  logic [Ports-1:0][ArchBits-1:0] read_arch_i,
    output logic [Ports-1:0][PregBits-1:0] read_preg_o,

    input logic [W-1:0]               write_valid_i,
    input logic [W-1:0]               write_fp_i,
    input logic [W-1:0][ArchBits-1:0] write_arch_i,
    input logic [W-1:0][PregBits-1:0] write_preg_i,

    input logic                snap_capture_i,
    input logic [SnapBits-1:0] snap_id_i,
    input logic [SlotBits-1:0] snap_slot_i,

    input logic                restore_i,
    input logic [SnapBits-1:0] restore_id_i,

    input logic [W-1:0]               undo_valid_i,
    input logic [W-1:0]               undo_fp_i,
    input logic [W-1:0][ArchBits-1:0] undo_arch_i,
    input logic [W-1:0][PregBits-1:0] undo_preg_i,

    input logic                                     copy_i,
    input logic [Cfg.IntArchRegs-1:0][PregBits-1:0] commit_int_i,
    input logic [ Cfg.FpArchRegs-1:0][PregBits-1:0] commit_fp_i
);

  localparam int unsigned IntArch = Cfg.IntArchRegs;
  localparam int unsigned FpArch = Cfg.FpArchRegs;
  localparam int unsigned Snapshots = Cfg.Snapshots;
  localparam int unsigned ArchSpan = 1 << ArchBits;

  typedef logic [PregBits-1:0] preg_t;
  typedef preg_t [IntArch-1:1] int_map_t;  // x0 is not stored
  typedef preg_t [FpArch-1:0] fp_map_t;

  function automatic fp_map_t fp_identity();
    fp_map_t map;
    for (int n = 0; n < FpArch; n++) begin
      map[n] = PregBits'(n);
    end
    return map;
  endfunction

  localparam fp_map_t FpMapReset = fp_identity();

  // SLOT PRIORITY
  function automatic logic [W-1:0] youngest(logic [W-1:0] hit);
    logic [W-1:0] younger_hit;
    younger_hit = '0;
    for (int j = W - 2; j >= 0; j--) begin
      younger_hit[j] = younger_hit[j+1] | hit[j+1];
    end
    return hit & ~younger_hit;
  endfunction

  function automatic logic [W-1:0] oldest(logic [W-1:0] hit);
    logic [W-1:0] older_hit;
    older_hit = '0;
    for (int j = 1; j < W; j++) begin
      older_hit[j] = older_hit[j-1] | hit[j-1];
    end
    return hit & ~older_hit;
  endfunction

  function automatic preg_t pick(logic [W-1:0] select, logic [W-1:0][PregBits-1:0] value);
    preg_t result;
    result = '0;
    for (int j = 0; j < W; j++) begin
      result |= value[j] & {PregBits{select[j]}};
    end
    return result;
  endfunction

  // STATE
  int_map_t int_map_q;
  int_map_t int_map_d;
  fp_map_t fp_map_q;
  fp_map_t fp_map_d;
  int_map_t [Snapshots-1:0] snap_int;
  fp_map_t [Snapshots-1:0] snap_fp;
  int_map_t int_capture;
  fp_map_t fp_capture;

  // READ PORTS
  preg_t [ArchSpan-1:0] int_view;
  preg_t [ArchSpan-1:0] fp_view;

  always_comb begin
    int_view = '0;
    fp_view = '0;
    int_view[IntArch-1:1] = int_map_q;
    fp_view[FpArch-1:0] = fp_map_q;
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      read_preg_o[p] = read_fp_i[p] ? fp_view[read_arch_i[p]] : int_view[read_arch_i[p]];
    end
  end

  // ENTRY HITS
  logic [W-1:0] capture_slots;
  logic [IntArch-1:1][W-1:0] int_write_hit;
  logic [IntArch-1:1][W-1:0] int_undo_hit;
  logic [FpArch-1:0][W-1:0] fp_write_hit;
  logic [FpArch-1:0][W-1:0] fp_undo_hit;

  always_comb begin
    for (int j = 0; j < W; j++) begin
      capture_slots[j] = j <= int'(snap_slot_i);
    end
    for (int n = 1; n < IntArch; n++) begin
      for (int j = 0; j < W; j++) begin
        int_write_hit[n][j] = write_valid_i[j] && !write_fp_i[j] && write_arch_i[j] == ArchBits'(n);
        int_undo_hit[n][j] = undo_valid_i[j] && !undo_fp_i[j] && undo_arch_i[j] == ArchBits'(n);
      end
    end
    for (int n = 0; n < FpArch; n++) begin
      for (int j = 0; j < W; j++) begin
        fp_write_hit[n][j] = write_valid_i[j] && write_fp_i[j] && write_arch_i[j] == ArchBits'(n);
        fp_undo_hit[n][j]  = undo_valid_i[j] && undo_fp_i[j] && undo_arch_i[j] == ArchBits'(n);
      end
    end
  end

  // RESTORE SELECT
  // Decoded so that an id past the last snapshot reads zero rather than an undefined entry.
  int_map_t restore_int;
  fp_map_t  restore_fp;

  always_comb begin
    restore_int = '0;
    restore_fp  = '0;
    for (int s = 0; s < Snapshots; s++) begin
      if (restore_id_i == SnapBits'(s)) begin
        restore_int = snap_int[s];
        restore_fp  = snap_fp[s];
      end
    end
  end

  // NEXT MAP AND CAPTURE
  // Group writes are tested first because they arrive last from R2. The four sources never meet
  // in one cycle, so the order has no other effect.
  always_comb begin
    int_map_d   = int_map_q;
    int_capture = int_map_q;
    for (int n = 1; n < IntArch; n++) begin
      if (|int_write_hit[n]) begin
        int_map_d[n] = pick(youngest(int_write_hit[n]), write_preg_i);
      end else if (|int_undo_hit[n]) begin
        int_map_d[n] = pick(oldest(int_undo_hit[n]), undo_preg_i);
      end else if (restore_i) begin
        int_map_d[n] = restore_int[n];
      end else if (copy_i) begin
        int_map_d[n] = commit_int_i[n];
      end
      if (|(int_write_hit[n] & capture_slots)) begin
        int_capture[n] = pick(youngest(int_write_hit[n] & capture_slots), write_preg_i);
      end
    end
  end

  always_comb begin
    fp_map_d   = fp_map_q;
    fp_capture = fp_map_q;
    for (int n = 0; n < FpArch; n++) begin
      if (|fp_write_hit[n]) begin
        fp_map_d[n] = pick(youngest(fp_write_hit[n]), write_preg_i);
      end else if (|fp_undo_hit[n]) begin
        fp_map_d[n] = pick(oldest(fp_undo_hit[n]), undo_preg_i);
      end else if (restore_i) begin
        fp_map_d[n] = restore_fp[n];
      end else if (copy_i) begin
        fp_map_d[n] = commit_fp_i[n];
      end
      if (|(fp_write_hit[n] & capture_slots)) begin
        fp_capture[n] = pick(youngest(fp_write_hit[n] & capture_slots), write_preg_i);
      end
    end
  end

  // Unused x0 entry of the architectural map
  logic unused_commit_x0;
  assign unused_commit_x0 = ^commit_int_i[0];

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_map_q <= '0;
      fp_map_q  <= FpMapReset;
    end else begin
      int_map_q <= int_map_d;
      fp_map_q  <= fp_map_d;
    end
  end

  // SNAPSHOT STORAGE
  // Each snapshot loads on its own gated clock, so its flops need no hold select. The contents
  // are data with no reset, and a restore never reads one before its capture.
  for (genvar s = 0; s < Snapshots; s++) begin : gen_snap
    logic capture;
    logic snap_clk;
    int_map_t snap_int_q;
    fp_map_t snap_fp_q;

    assign capture = snap_capture_i && snap_id_i == SnapBits'(s);

    rmr_clock_gate u_clock_gate (
        .clk_i        (clk_i),
        .enable_i     (capture),
        .test_enable_i(1'b0),
        .clk_o        (snap_clk)
    );

    always_ff @(posedge snap_clk) begin
      snap_int_q <= int_capture;
      snap_fp_q  <= fp_capture;
    end

    assign snap_int[s] = snap_int_q;
    assign snap_fp[s]  = snap_fp_q;
  end

  // ASSERTIONS
  logic writing;
  logic undoing;

  assign writing = |write_valid_i || snap_capture_i;
  assign undoing = |undo_valid_i;

  a_sources_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    3'(writing) + 3'(restore_i) + 3'(undoing) + 3'(copy_i) <= 3'd1)
  else $error("map writes, restore, undo and copy meet");

  a_capture_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !snap_capture_i || (int'(snap_slot_i) < W && int'(snap_id_i) < Snapshots))
  else $error("snapshot capture slot or id out of range");

  a_restore_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !restore_i || int'(restore_id_i) < Snapshots)
  else $error("restore id out of range");

  for (genvar j = 0; j < W; j++) begin : gen_slot_checks
    a_write_no_x0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_valid_i[j] || write_fp_i[j] || write_arch_i[j] != '0)
    else $error("slot %0d writes x0", j);

    a_write_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_valid_i[j] || int'(write_arch_i[j]) < (write_fp_i[j] ? FpArch : IntArch))
    else $error("slot %0d writes a register the map lacks", j);

    a_undo_no_x0 :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !undo_valid_i[j] || undo_fp_i[j] || undo_arch_i[j] != '0)
    else $error("slot %0d undoes x0", j);

    a_undo_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !undo_valid_i[j] || int'(undo_arch_i[j]) < (undo_fp_i[j] ? FpArch : IntArch))
    else $error("slot %0d undoes a register the map lacks", j);
  end

`ifndef SYNTHESIS
  // Snapshot contents are not reset, so track which ones hold a capture.
  logic [Snapshots-1:0] snap_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_written_q <= '0;
    end else if (snap_capture_i && int'(snap_id_i) < Snapshots) begin
      snap_written_q[snap_id_i] <= 1'b1;
    end
  end

  a_restore_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !restore_i || snap_written_q[restore_id_i])
  else $error("restore of snapshot %0d before any capture", restore_id_i);
`endif

endmodule
