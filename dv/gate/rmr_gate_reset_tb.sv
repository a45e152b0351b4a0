// Reset of the synthesized netlist from unknown state, checking that every control output is known.
module rmr_gate_reset_tb
  import rmr_pkg::*;
#(
    parameter int unsigned Build = RmrBuildDefault
);

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CheckCycles = 16;
  localparam time HalfPeriod = 1250ps;

  logic               clk;
  logic               rst_n;
  int unsigned        unknown_count;

  // DEVICE PORTS
  logic               decode_valid;
  logic               decode_ready;
  logic        [31:0] dec_valid;
  logic        [31:0] dec_insn                   [8];
  logic        [31:0] dec_pc                     [8];
  logic        [31:0] dec_low_conf;
  logic        [31:0] dec_payload                [8];
  logic        [31:0] dec_history;
  logic               dispatch_valid;
  logic               dispatch_ready;
  logic        [31:0] disp_row;
  logic        [31:0] disp_valid;
  logic        [31:0] disp_operand_valid         [8];
  logic        [31:0] disp_operand_fp            [8];
  logic        [31:0] disp_rd                    [8];
  logic        [31:0] disp_rs1                   [8];
  logic        [31:0] disp_rs2                   [8];
  logic        [31:0] disp_rs3                   [8];
  logic        [31:0] disp_move_elim;
  logic        [31:0] disp_zero_idiom;
  logic        [31:0] disp_byp_load;
  logic        [31:0] disp_snap_valid;
  logic        [31:0] disp_snap_id               [8];
  logic        [31:0] disp_payload               [8];
  logic        [ 1:0] resolve_valid;
  logic        [ 1:0] resolve_ready;
  logic        [31:0] res_row                    [2];
  logic        [31:0] res_slot                   [2];
  logic        [ 1:0] res_snap_valid;
  logic        [31:0] res_snap_id                [2];
  logic        [ 1:0] res_mispredict;
  logic               commit_valid;
  logic               commit_ready;
  logic        [31:0] com_count;
  logic        [31:0] com_pc                     [8];
  logic        [31:0] com_addr                   [8];
  logic        [31:0] com_history;
  logic               flush_valid;
  logic               flush_ready;
  logic               flush_kind;
  logic        [31:0] flush_row;
  logic        [31:0] flush_slot;
  logic        [31:0] event_renamed;
  logic        [31:0] event_move_eligible;
  logic        [31:0] event_move_eliminated;
  logic        [31:0] event_zero_idiom;
  logic        [31:0] event_decline_saturated;
  logic        [31:0] event_decline_full;
  logic        [31:0] event_decline_ports;
  logic        [31:0] event_flags;
  logic        [31:0] event_train_dropped;
  logic        [31:0] status_int_free;
  logic        [31:0] status_fp_free;
  logic        [31:0] status_rows_used;
  logic        [31:0] status_share_used;
  logic               status_recovering;
  logic               status_commit_busy;

  rmr_tb_top #(
      .Build(Build)
  ) u_top (
      .clk_i                       (clk),
      .rst_ni                      (rst_n),
      .decode_valid_i              (decode_valid),
      .decode_ready_o              (decode_ready),
      .dec_valid_i                 (dec_valid),
      .dec_insn_i                  (dec_insn),
      .dec_pc_i                    (dec_pc),
      .dec_low_conf_i              (dec_low_conf),
      .dec_payload_i               (dec_payload),
      .dec_history_i               (dec_history),
      .dispatch_valid_o            (dispatch_valid),
      .dispatch_ready_i            (dispatch_ready),
      .disp_row_o                  (disp_row),
      .disp_valid_o                (disp_valid),
      .disp_operand_valid_o        (disp_operand_valid),
      .disp_operand_fp_o           (disp_operand_fp),
      .disp_rd_o                   (disp_rd),
      .disp_rs1_o                  (disp_rs1),
      .disp_rs2_o                  (disp_rs2),
      .disp_rs3_o                  (disp_rs3),
      .disp_move_elim_o            (disp_move_elim),
      .disp_zero_idiom_o           (disp_zero_idiom),
      .disp_byp_load_o             (disp_byp_load),
      .disp_snap_valid_o           (disp_snap_valid),
      .disp_snap_id_o              (disp_snap_id),
      .disp_payload_o              (disp_payload),
      .resolve_valid_i             (resolve_valid),
      .resolve_ready_o             (resolve_ready),
      .res_row_i                   (res_row),
      .res_slot_i                  (res_slot),
      .res_snap_valid_i            (res_snap_valid),
      .res_snap_id_i               (res_snap_id),
      .res_mispredict_i            (res_mispredict),
      .commit_valid_i              (commit_valid),
      .commit_ready_o              (commit_ready),
      .com_count_i                 (com_count),
      .com_pc_i                    (com_pc),
      .com_addr_i                  (com_addr),
      .com_history_i               (com_history),
      .flush_valid_i               (flush_valid),
      .flush_ready_o               (flush_ready),
      .flush_kind_i                (flush_kind),
      .flush_row_i                 (flush_row),
      .flush_slot_i                (flush_slot),
      .event_renamed_o             (event_renamed),
      .event_move_eligible_o       (event_move_eligible),
      .event_move_eliminated_o     (event_move_eliminated),
      .event_zero_idiom_o          (event_zero_idiom),
      .event_decline_saturated_o   (event_decline_saturated),
      .event_decline_full_o        (event_decline_full),
      .event_decline_ports_o       (event_decline_ports),
      .event_flags_o               (event_flags),
      .event_train_dropped_o       (event_train_dropped),
      .status_int_free_o           (status_int_free),
      .status_fp_free_o            (status_fp_free),
      .status_rows_used_o          (status_rows_used),
      .status_share_used_o         (status_share_used),
      .status_recovering_o         (status_recovering),
      .status_commit_busy_o        (status_commit_busy)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = ~clk;
  end

  // STIMULUS
  // Valids are held low and every data input stays unknown, so no control
  // output may take its value from data.
  initial begin
    rst_n          = 1'b0;
    decode_valid   = 1'b0;
    resolve_valid  = '0;
    commit_valid   = 1'b0;
    flush_valid    = 1'b0;
    dispatch_ready = 1'b1;
    dec_valid      = 'x;
    dec_low_conf   = 'x;
    dec_history    = 'x;
    res_snap_valid = 'x;
    res_mispredict = 'x;
    com_count      = 'x;
    com_history    = 'x;
    flush_kind     = 1'bx;
    flush_row      = 'x;
    flush_slot     = 'x;
    for (int i = 0; i < 8; i++) begin
      dec_insn[i]    = 'x;
      dec_pc[i]      = 'x;
      dec_payload[i] = 'x;
      com_pc[i]      = 'x;
      com_addr[i]    = 'x;
    end
    for (int lane = 0; lane < 2; lane++) begin
      res_row[lane]     = 'x;
      res_slot[lane]    = 'x;
      res_snap_id[lane] = 'x;
    end

    // Every ready and valid output is low in reset.
    unknown_count = 0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_value("decode_ready_o", 32'(decode_ready), 32'd0);
      check_value("dispatch_valid_o", 32'(dispatch_valid), 32'd0);
      check_value("resolve_ready_o", 32'(resolve_ready), 32'd0);
      check_value("commit_ready_o", 32'(commit_ready), 32'd0);
      check_value("flush_ready_o", 32'(flush_ready), 32'd0);
    end
    rst_n = 1'b1;

    repeat (CheckCycles) begin
      @(negedge clk);
      check_known("decode_ready_o", 32'(decode_ready));
      check_known("dispatch_valid_o", 32'(dispatch_valid));
      // The slot valids are fields of the response, which dispatch_valid_o qualifies.
      if (dispatch_valid !== 1'b0) begin
        check_known("disp_valid_o", disp_valid);
      end
      check_known("resolve_ready_o", 32'(resolve_ready));
      check_known("commit_ready_o", 32'(commit_ready));
      check_known("flush_ready_o", 32'(flush_ready));
      check_known("event_renamed_o", event_renamed);
      check_known("event_move_eligible_o", event_move_eligible);
      check_known("event_move_eliminated_o", event_move_eliminated);
      check_known("event_zero_idiom_o", event_zero_idiom);
      check_known("event_decline_ports_o", event_decline_ports);
      check_known("event_decline_saturated_o", event_decline_saturated);
      check_known("event_decline_full_o", event_decline_full);
      check_known("event_flags_o", event_flags);
      check_known("event_train_dropped_o", event_train_dropped);
      check_known("status_int_free_o", status_int_free);
      check_known("status_fp_free_o", status_fp_free);
      check_known("status_rows_used_o", status_rows_used);
      check_known("status_share_used_o", status_share_used);
      check_known("status_recovering_o", 32'(status_recovering));
      check_known("status_commit_busy_o", 32'(status_commit_busy));
      check_value("resolve_ready_o", 32'(resolve_ready), 32'd3);
      check_value("commit_ready_o", 32'(commit_ready), 32'd1);
      check_value("flush_ready_o", 32'(flush_ready), 32'd1);
    end

    if (unknown_count == 0) begin
      $display("PASS: every control output known for %0d cycles after reset", CheckCycles);
    end else begin
      $error("%0d control output values unknown or wrong around reset", unknown_count);
    end
    $finish;
  end

  task automatic check_value(input string name, input logic [31:0] value,
                             input logic [31:0] expected);
    if (value !== expected) begin
      unknown_count++;
      $error("%s is %b where %0d is expected", name, value, expected);
    end
  endtask

  task automatic check_known(input string name, input logic [31:0] value);
    if ($isunknown(value)) begin
      unknown_count++;
      $error("%s is unknown after reset: %b", name, value);
    end
  endtask

endmodule
