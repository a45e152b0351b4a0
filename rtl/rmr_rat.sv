// Top of the Remora-RAT register rename and reclamation engine.
module rmr_rat
  import rmr_pkg::*;
#(
    parameter int unsigned Build = RmrBuildDefault,  // a named build; Cfg can also be given whole
    parameter rmr_cfg_t Cfg = rmr_build_cfg(rmr_build_e'(Build)),

    localparam int unsigned W              = Cfg.Width,
    localparam int unsigned PregBits       = rmr_preg_bits(Cfg),
    localparam int unsigned RowBits        = rmr_row_bits(Cfg),
    localparam int unsigned SlotBits       = rmr_slot_bits(Cfg),
    localparam int unsigned CountBits      = rmr_count_bits(Cfg),
    localparam int unsigned SnapBits       = rmr_snap_bits(Cfg),
    localparam int unsigned RowCountBits   = rmr_row_count_bits(Cfg),
    localparam int unsigned FreeCountBits  = rmr_free_count_bits(Cfg),
    localparam int unsigned ShareCountBits = rmr_share_count_bits(Cfg),

    // DECODE REQUEST
    parameter type decode_slot_t = struct packed {
      logic                       valid;
      logic [31:0]                insn;
      logic [Cfg.PcBits-1:0]      pc;
      logic                       low_conf;
      logic [Cfg.PayloadBits-1:0] payload;
    },
    parameter type decode_req_t = struct packed {
      decode_slot_t [W-1:0]    slot;
      logic [Cfg.HistBits-1:0] history;
    },

    // DISPATCH RESPONSE
    parameter type operand_t = struct packed {
      logic                valid;
      logic                fp;
      logic [PregBits-1:0] preg;
    },
    parameter type dispatch_slot_t = struct packed {
      logic                       valid;
      operand_t                   rd;
      operand_t                   rs1;
      operand_t                   rs2;
      operand_t                   rs3;
      logic                       move_elim;
      logic                       zero_idiom;
      logic                       byp_load;
      logic                       snap_valid;
      logic [SnapBits-1:0]        snap_id;
      logic [Cfg.PayloadBits-1:0] payload;
    },
    parameter type dispatch_rsp_t = struct packed {
      logic [RowBits-1:0]     row;
      dispatch_slot_t [W-1:0] slot;
    },

    // RESOLVE, COMMIT AND FLUSH REQUESTS
    parameter type resolve_req_t = struct packed {
      logic [RowBits-1:0]  row;
      logic [SlotBits-1:0] slot;
      logic                snap_valid;
      logic [SnapBits-1:0] snap_id;
      logic                mispredict;
    },
    parameter type commit_slot_t = struct packed {
      logic [Cfg.PcBits-1:0]   pc;
      logic [Cfg.AddrBits-1:0] addr;
    },
    parameter type commit_req_t = struct packed {
      logic [CountBits-1:0]    count;
      commit_slot_t [W-1:0]    slot;
      logic [Cfg.HistBits-1:0] history;
    },
    parameter type flush_req_t = struct packed {
      rmr_flush_e          kind;
      logic [RowBits-1:0]  row;
      logic [SlotBits-1:0] slot;
    },

    // EVENTS AND STATUS
    parameter type event_t = struct packed {
      logic [CountBits-1:0] renamed;
      logic [CountBits-1:0] move_eligible;
      logic [CountBits-1:0] move_eliminated;
      logic [CountBits-1:0] zero_idiom;
      logic [CountBits-1:0] decline_saturated;
      logic [CountBits-1:0] decline_full;
      logic [CountBits-1:0] decline_ports;
      logic                 trim;
      logic                 byp_predicted;
      logic                 byp_made;
      logic                 byp_declined;
      logic                 byp_mismatch;
      logic                 snap_taken;
      logic                 snap_unavailable;
      logic                 walk_cycle;
      logic                 stall_int_regs;
      logic                 stall_fp_regs;
      logic                 stall_row;
      logic                 stall_dispatch;
      logic                 stall_recovery;
      logic [CountBits-1:0] train_dropped;
    },
    parameter type status_t = struct packed {
      logic [FreeCountBits-1:0]  int_free;
      logic [FreeCountBits-1:0]  fp_free;
      logic [RowCountBits-1:0]   rows_used;
      logic [ShareCountBits-1:0] share_used;
      logic                      recovering;
      logic                      commit_busy;
    }
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        decode_valid_i,
    output logic        decode_ready_o,
    input  decode_req_t decode_req_i,

    output logic          dispatch_valid_o,
    input  logic          dispatch_ready_i,
    output dispatch_rsp_t dispatch_rsp_o,

    input  logic         [1:0] resolve_valid_i,
    output logic         [1:0] resolve_ready_o,
    input  resolve_req_t [1:0] resolve_req_i,

    input  logic        commit_valid_i,
    output logic        commit_ready_o,
    input  commit_req_t commit_req_i,

    input  logic       flush_valid_i,
    output logic       flush_ready_o,
    input  flush_req_t flush_req_i,

    output event_t  event_o,
    output status_t status_o
);

  localparam int unsigned ArchBits = rmr_arch_bits(Cfg);
  localparam int unsigned IntArch = Cfg.IntArchRegs;
  localparam int unsigned FpArch = Cfg.FpArchRegs;
  localparam int unsigned Ports = 4 * W;
  localparam int unsigned SharePorts = rmr_share_ports(Cfg);
  localparam bit Sharing = rmr_sharing(Cfg);
  localparam int unsigned DistBits = rmr_dist_bits(Cfg);
  localparam int unsigned SeqBits = rmr_seq_bits(Cfg);

  // INTERNAL TYPES
  typedef struct packed {
    logic                     valid;
    logic                     rd_valid;     // writes a mapped register
    logic                     rd_fp;
    logic [ArchBits-1:0]      rd;           // as encoded, read with rd_valid
    logic [2:0]               src_valid;    // rs1, rs2, rs3
    logic [2:0]               src_fp;
    logic [2:0][ArchBits-1:0] src;          // as encoded, read with src_valid
    logic [2:0]               src_link;     // produced by an older slot of the group
    logic [2:0][W-1:0]        src_writer;   // youngest such slot, one-hot
    logic                     old_link;     // rd written by an older slot of the group
    logic [W-1:0]             old_writer;   // youngest such slot, one-hot
    logic                     last_writer;  // youngest writer of rd in the group
    logic                     move;
    logic                     move_src;     // 0 for rs1, 1 for rs2
    logic                     zero_idiom;
    rmr_mem_e                 mem;
    logic                     branch;       // conditional branch or jalr
  } dec_slot_t;

  typedef struct packed {
    logic                rd_valid;
    logic                rd_fp;
    logic [ArchBits-1:0] rd;
    logic                alloc;     // took a register from its free list
    logic                share;     // shares new_preg through a buffer entry
    rmr_log_mem_e        mem;
    logic [PregBits-1:0] new_preg;  // a store's data register for a store
    logic [PregBits-1:0] old_preg;
  } log_entry_t;

  typedef struct packed {
    logic                lookup;     // the group was looked up
    rmr_provider_e       provider;
    logic [1:0]          conf;
    logic [DistBits-1:0] dist_row;
    logic [SlotBits-1:0] dist_slot;
    logic                mismatch;   // first group after a bypass mismatch
  } pred_info_t;

  typedef struct packed {
    logic                    load_valid;
    logic                    load_fp;
    logic [SeqBits-1:0]      load_seq;       // sequence row and slot
    logic [Cfg.PcBits-1:0]   load_pc;
    logic [Cfg.AddrBits-1:0] load_addr;
    logic [Cfg.HistBits-1:0] history;
    pred_info_t              info;           // lookup only for the row's looked-up load
    logic                    store_valid;
    logic                    store_wide;     // sd or fsd
    logic                    store_fp;
    logic [SeqBits-1:0]      store_seq;
    logic [Cfg.AddrBits-1:0] store_addr;
    logic                    store_younger;  // than the load, with both valid
    logic                    store_dropped;  // the row had other stores
    logic [SeqBits-1:0]      dropped_seq;    // youngest of them
    logic                    older_dropped;  // one of them is older than the load
    logic [SeqBits-1:0]      older_seq;      // youngest of those
  } train_req_t;

  // NETS
  decode_req_t                                     load_group;
  dec_slot_t   [             W-1:0]                load_dec;

  logic        [         Ports-1:0]                map_read_fp;
  logic        [         Ports-1:0][ ArchBits-1:0] map_read_arch;
  logic        [         Ports-1:0][ PregBits-1:0] map_read_preg;
  logic        [             W-1:0]                map_write_valid;
  logic        [             W-1:0]                map_write_fp;
  logic        [             W-1:0][ ArchBits-1:0] map_write_arch;
  logic        [             W-1:0][ PregBits-1:0] map_write_preg;
  logic        [       IntArch-1:0][ PregBits-1:0] commit_int_map;
  logic        [        FpArch-1:0][ PregBits-1:0] commit_fp_map;

  logic        [             W-1:0][ PregBits-1:0] int_window;
  logic        [     CountBits-1:0]                int_window_count;
  logic                                            pop;
  logic        [     CountBits-1:0]                int_pops;
  logic        [             W-1:0]                int_pop_extra;
  logic        [             W-1:0]                int_snap_pops;
  logic        [ FreeCountBits-1:0]                int_free_count;
  logic        [             W-1:0][ PregBits-1:0] fp_window;
  logic        [     CountBits-1:0]                fp_window_count;
  logic        [     CountBits-1:0]                fp_pops;
  logic        [             W-1:0]                fp_pop_extra;
  logic        [             W-1:0]                fp_snap_pops;
  logic        [ FreeCountBits-1:0]                fp_free_count;

  logic        [             W-1:0]                int_release_valid;
  logic        [             W-1:0][ PregBits-1:0] int_release_preg;
  logic        [     CountBits-1:0]                int_commit_pops;
  logic        [             W-1:0]                fp_release_valid;
  logic        [             W-1:0][ PregBits-1:0] fp_release_preg;
  logic        [     CountBits-1:0]                fp_commit_pops;

  logic                                            snap_capture;
  logic        [      SnapBits-1:0]                snap_capture_id;
  logic        [      SlotBits-1:0]                snap_capture_slot;
  logic        [ Cfg.Snapshots-1:0]                snap_free;

  logic                                            log_alloc;
  logic        [     CountBits-1:0]                log_alloc_len;
  log_entry_t  [             W-1:0]                log_alloc_entry;
  logic        [       RowBits-1:0]                tail_row;
  logic                                            row_avail;
  logic        [  RowCountBits-1:0]                rows_used;
  logic        [  RowCountBits-1:0]                rows_used_next;
  logic        [       RowBits-1:0]                commit_row;
  logic        [     CountBits-1:0]                commit_slot;
  logic        [     CountBits-1:0]                commit_slot_next;
  logic        [       RowBits-1:0]                c1_row;
  log_entry_t  [             W-1:0]                c1_entry;
  logic        [       RowBits-1:0]                walk_row;
  logic        [       RowBits-1:0]                walk_row_next;
  log_entry_t  [             W-1:0]                walk_entry;
  log_entry_t  [             W-1:0]                walk_entry_next;
  logic        [   Cfg.RobRows-1:0][CountBits-1:0] row_len;
  logic        [   Cfg.RobRows-1:0][CountBits-1:0] row_len_next;
  logic                                            cut;
  logic        [       RowBits-1:0]                cut_row;
  logic        [     CountBits-1:0]                cut_len;
  logic                                            commit_busy;

  logic                                            rec_kill;
  logic                                            rec_busy;
  logic                                            rec_busy_next;
  logic                                            rec_restore;
  logic        [      SnapBits-1:0]                rec_restore_id;
  logic        [             W-1:0]                undo_valid;
  logic        [             W-1:0]                undo_fp;
  logic        [             W-1:0][ ArchBits-1:0] undo_arch;
  logic        [             W-1:0][ PregBits-1:0] undo_preg;
  logic        [     CountBits-1:0]                int_return;
  logic        [     CountBits-1:0]                fp_return;
  logic                                            rec_copy;
  logic                                            rec_walk_cycle;
  logic        [    SharePorts-1:0]                unshare_valid;
  logic        [    SharePorts-1:0]                unshare_fp;
  logic        [    SharePorts-1:0][ PregBits-1:0] unshare_preg;
  logic        [    SharePorts-1:0][CountBits-1:0] unshare_count;
  logic        [   Cfg.RobRows-1:0]                row_share;

  logic        [    SharePorts-1:0]                share_valid;
  logic        [    SharePorts-1:0]                share_fp;
  logic        [    SharePorts-1:0][ PregBits-1:0] share_preg;
  logic        [    SharePorts-1:0]                share_new;
  logic        [    SharePorts-1:0]                share_joined;
  logic        [    SharePorts-1:0][ PregBits-1:0] share_tag;
  logic        [    SharePorts-1:0][CountBits-1:0] share_count;
  logic        [    SharePorts-1:0][        W-1:0] share_capture;
  logic        [    SharePorts-1:0][        W-1:0] share_bypass;
  logic        [    SharePorts-1:0][        W-1:0] share_accept;
  logic        [    SharePorts-1:0]                share_full;
  logic                                            share_apply;
  logic        [ShareCountBits-1:0]                share_used;
  logic                                            trim;
  logic        [             W-1:0]                share_commit_valid;
  logic        [             W-1:0]                share_commit_fp;
  logic        [             W-1:0][ PregBits-1:0] share_commit_preg;
  logic        [             W-1:0]                share_commit_release;
  logic        [             W-1:0]                share_retire_valid;
  logic        [             W-1:0]                share_retire_fp;
  logic        [             W-1:0][ PregBits-1:0] share_retire_preg;
  logic                                            zombie_valid;
  logic                                            zombie_fp;
  logic        [      PregBits-1:0]                zombie_preg;
  logic                                            zombie_taken;

  logic                                            lookup;
  logic                                            lookup_first;
  logic                                            lookup_load;
  logic        [    Cfg.PcBits-1:0]                lookup_pc;
  logic        [  Cfg.HistBits-1:0]                lookup_history;
  logic        [       RowBits-1:0]                r1_row;
  logic                                            pred_valid;
  logic                                            pred_confident;
  pred_info_t                                      pred_info;
  logic        [       RowBits-1:0]                pred_row;
  logic        [       RowBits-1:0]                prod_row;
  log_entry_t  [             W-1:0]                prod_entry;
  pred_info_t                                      log_alloc_pred;
  pred_info_t                                      c1_pred;
  logic        [Cfg.SeqRowBits-1:0]                commit_seq_row;
  logic                                            train_valid;
  train_req_t                                      train_req;
  logic        [     CountBits-1:0]                commit_train_dropped;
  logic        [     CountBits-1:0]                pred_train_dropped;
  logic        [     CountBits-1:0]                train_dropped;
  logic                                            mismatch;

  // FRONT OF THE PIPELINE
  rmr_group_decode #(
      .Cfg         (Cfg),
      .decode_req_t(decode_req_t),
      .dec_slot_t  (dec_slot_t)
  ) u_group_decode (
      .group_i(load_group),
      .dec_o  (load_dec)
  );

  rmr_rename_pipe #(
      .Cfg           (Cfg),
      .decode_req_t  (decode_req_t),
      .dispatch_rsp_t(dispatch_rsp_t),
      .event_t       (event_t),
      .dec_slot_t    (dec_slot_t),
      .log_entry_t   (log_entry_t),
      .pred_info_t   (pred_info_t)
  ) u_rename_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .decode_valid_i     (decode_valid_i),
      .decode_ready_o     (decode_ready_o),
      .decode_req_i       (decode_req_i),
      .dispatch_valid_o   (dispatch_valid_o),
      .dispatch_ready_i   (dispatch_ready_i),
      .dispatch_rsp_o     (dispatch_rsp_o),
      .lookup_o           (lookup),
      .lookup_first_o     (lookup_first),
      .lookup_load_o      (lookup_load),
      .lookup_pc_o        (lookup_pc),
      .lookup_history_o   (lookup_history),
      .r1_row_o           (r1_row),
      .pred_valid_i       (pred_valid),
      .pred_confident_i   (pred_confident),
      .pred_info_i        (pred_info),
      .pred_row_i         (pred_row),
      .prod_row_o         (prod_row),
      .prod_entry_i       (prod_entry),
      .load_group_o       (load_group),
      .load_dec_i         (load_dec),
      .map_read_fp_o      (map_read_fp),
      .map_read_arch_o    (map_read_arch),
      .map_read_preg_i    (map_read_preg),
      .map_write_valid_o  (map_write_valid),
      .map_write_fp_o     (map_write_fp),
      .map_write_arch_o   (map_write_arch),
      .map_write_preg_o   (map_write_preg),
      .share_valid_o      (share_valid),
      .share_fp_o         (share_fp),
      .share_preg_o       (share_preg),
      .share_new_o        (share_new),
      .share_joined_o     (share_joined),
      .share_tag_o        (share_tag),
      .share_count_o      (share_count),
      .share_capture_o    (share_capture),
      .share_bypass_o     (share_bypass),
      .share_accept_i     (share_accept),
      .share_full_i       (share_full),
      .share_apply_o      (share_apply),
      .trim_i             (trim),
      .int_window_i       (int_window),
      .int_window_count_i (int_window_count),
      .pop_o              (pop),
      .int_pops_o         (int_pops),
      .int_pop_extra_o    (int_pop_extra),
      .int_snap_pops_o    (int_snap_pops),
      .fp_window_i        (fp_window),
      .fp_window_count_i  (fp_window_count),
      .fp_pops_o          (fp_pops),
      .fp_pop_extra_o     (fp_pop_extra),
      .fp_snap_pops_o     (fp_snap_pops),
      .snap_free_i        (snap_free),
      .snap_capture_o     (snap_capture),
      .snap_capture_id_o  (snap_capture_id),
      .snap_capture_slot_o(snap_capture_slot),
      .log_alloc_o        (log_alloc),
      .log_alloc_len_o    (log_alloc_len),
      .log_alloc_entry_o  (log_alloc_entry),
      .log_alloc_pred_o   (log_alloc_pred),
      .tail_row_i         (tail_row),
      .row_avail_i        (row_avail),
      .commit_row_i       (commit_row),
      .commit_slot_i      (commit_slot),
      .row_len_i          (row_len),
      .rows_used_next_i   (rows_used_next),
      .commit_slot_next_i (commit_slot_next),
      .row_len_next_i     (row_len_next),
      .kill_i             (rec_kill),
      .rec_busy_i         (rec_busy),
      .rec_busy_next_i    (rec_busy_next),
      .walk_cycle_i       (rec_walk_cycle),
      .mismatch_i         (mismatch),
      .train_dropped_i    (train_dropped),
      .event_o            (event_o)
  );

  // MAPPINGS
  rmr_map_table #(
      .Cfg(Cfg)
  ) u_map_table (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_fp_i     (map_read_fp),
      .read_arch_i   (map_read_arch),
      .read_preg_o   (map_read_preg),
      .write_valid_i (map_write_valid),
      .write_fp_i    (map_write_fp),
      .write_arch_i  (map_write_arch),
      .write_preg_i  (map_write_preg),
      .snap_capture_i(snap_capture),
      .snap_id_i     (snap_capture_id),
      .snap_slot_i   (snap_capture_slot),
      .restore_i     (rec_restore),
      .restore_id_i  (rec_restore_id),
      .undo_valid_i  (undo_valid),
      .undo_fp_i     (undo_fp),
      .undo_arch_i   (undo_arch),
      .undo_preg_i   (undo_preg),
      .copy_i        (rec_copy),
      .commit_int_i  (commit_int_map),
      .commit_fp_i   (commit_fp_map)
  );

  // FREE LISTS
  rmr_free_list #(
      .Cfg      (Cfg),
      .Entries  (Cfg.IntPhysRegs - 1),
      .FirstFree(1),
      .InitCount(Cfg.IntPhysRegs - 1)
  ) u_int_free_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_o       (int_window),
      .window_count_o (int_window_count),
      .pop_count_i    (int_pops),
      .pop_extra_i    (int_pop_extra),
      .pop_i          (pop),
      .snap_capture_i (snap_capture),
      .snap_id_i      (snap_capture_id),
      .snap_pops_i    (int_snap_pops),
      .restore_i      (rec_restore),
      .restore_id_i   (rec_restore_id),
      .return_count_i (int_return),
      .copy_i         (rec_copy),
      .release_valid_i(int_release_valid),
      .release_preg_i (int_release_preg),
      .commit_pops_i  (int_commit_pops),
      .free_count_o   (int_free_count)
  );

  rmr_free_list #(
      .Cfg      (Cfg),
      .Entries  (Cfg.FpPhysRegs),
      .FirstFree(Cfg.FpArchRegs),
      .InitCount(Cfg.FpPhysRegs - Cfg.FpArchRegs)
  ) u_fp_free_list (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .window_o       (fp_window),
      .window_count_o (fp_window_count),
      .pop_count_i    (fp_pops),
      .pop_extra_i    (fp_pop_extra),
      .pop_i          (pop),
      .snap_capture_i (snap_capture),
      .snap_id_i      (snap_capture_id),
      .snap_pops_i    (fp_snap_pops),
      .restore_i      (rec_restore),
      .restore_id_i   (rec_restore_id),
      .return_count_i (fp_return),
      .copy_i         (rec_copy),
      .release_valid_i(fp_release_valid),
      .release_preg_i (fp_release_preg),
      .commit_pops_i  (fp_commit_pops),
      .free_count_o   (fp_free_count)
  );

  // ROWS
  rmr_log_mem_e [W-1:0] commit_mem;  // memory kinds of the commit row

  rmr_rename_log #(
      .Cfg        (Cfg),
      .log_entry_t(log_entry_t),
      .pred_info_t(pred_info_t)
  ) u_rename_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (log_alloc),
      .alloc_len_i       (log_alloc_len),
      .alloc_entry_i     (log_alloc_entry),
      .alloc_pred_i      (log_alloc_pred),
      .tail_row_o        (tail_row),
      .row_avail_o       (row_avail),
      .rows_used_o       (rows_used),
      .rows_used_next_o  (rows_used_next),
      .commit_i          (commit_valid_i & commit_ready_o),
      .commit_count_i    (commit_req_i.count),
      .commit_row_o      (commit_row),
      .commit_slot_o     (commit_slot),
      .commit_slot_next_o(commit_slot_next),
      .commit_seq_row_o  (commit_seq_row),
      .commit_mem_o      (commit_mem),
      .c1_row_i          (c1_row),
      .c1_entry_o        (c1_entry),
      .c1_pred_o         (c1_pred),
      .prod_row_i        (prod_row),
      .prod_entry_o      (prod_entry),
      .walk_row_i        (walk_row),
      .walk_row_next_i   (walk_row_next),
      .walk_entry_o      (walk_entry),
      .walk_entry_next_o (walk_entry_next),
      .row_len_o         (row_len),
      .row_len_next_o    (row_len_next),
      .row_share_o       (row_share),
      .cut_i             (cut),
      .cut_row_i         (cut_row),
      .cut_len_i         (cut_len)
  );

  // COMMIT
  rmr_commit_map #(
      .Cfg         (Cfg),
      .commit_req_t(commit_req_t),
      .log_entry_t (log_entry_t),
      .pred_info_t (pred_info_t),
      .train_req_t (train_req_t)
  ) u_commit_map (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .commit_valid_i        (commit_valid_i),
      .commit_ready_o        (commit_ready_o),
      .commit_req_i          (commit_req_i),
      .commit_row_i          (commit_row),
      .commit_slot_i         (commit_slot),
      .commit_seq_row_i      (commit_seq_row),
      .commit_mem_i          (commit_mem),
      .c1_row_o              (c1_row),
      .c1_entry_i            (c1_entry),
      .c1_pred_i             (c1_pred),
      .int_release_valid_o   (int_release_valid),
      .int_release_preg_o    (int_release_preg),
      .int_commit_pops_o     (int_commit_pops),
      .fp_release_valid_o    (fp_release_valid),
      .fp_release_preg_o     (fp_release_preg),
      .fp_commit_pops_o      (fp_commit_pops),
      .share_commit_valid_o  (share_commit_valid),
      .share_commit_fp_o     (share_commit_fp),
      .share_commit_preg_o   (share_commit_preg),
      .share_commit_release_i(share_commit_release),
      .share_retire_valid_o  (share_retire_valid),
      .share_retire_fp_o     (share_retire_fp),
      .share_retire_preg_o   (share_retire_preg),
      .zombie_valid_i        (zombie_valid),
      .zombie_fp_i           (zombie_fp),
      .zombie_preg_i         (zombie_preg),
      .zombie_taken_o        (zombie_taken),
      .int_map_o             (commit_int_map),
      .fp_map_o              (commit_fp_map),
      .busy_o                (commit_busy),
      .train_valid_o         (train_valid),
      .train_req_o           (train_req),
      .train_dropped_o       (commit_train_dropped)
  );

  // RECOVERY
  rmr_recovery #(
      .Cfg          (Cfg),
      .resolve_req_t(resolve_req_t),
      .flush_req_t  (flush_req_t),
      .log_entry_t  (log_entry_t)
  ) u_recovery (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .resolve_valid_i  (resolve_valid_i),
      .resolve_ready_o  (resolve_ready_o),
      .resolve_req_i    (resolve_req_i),
      .flush_valid_i    (flush_valid_i),
      .flush_ready_o    (flush_ready_o),
      .flush_req_i      (flush_req_i),
      .tail_row_i       (tail_row),
      .rows_used_i      (rows_used),
      .commit_row_i     (commit_row),
      .commit_slot_i    (commit_slot),
      .commit_i         (commit_valid_i & commit_ready_o),
      .commit_count_i   (commit_req_i.count),
      .commit_busy_i    (commit_busy),
      .snap_free_o      (snap_free),
      .snap_capture_i   (snap_capture),
      .snap_id_i        (snap_capture_id),
      .snap_row_i       (tail_row),
      .snap_slot_i      (snap_capture_slot),
      .walk_row_o       (walk_row),
      .walk_row_next_o  (walk_row_next),
      .walk_entry_i     (walk_entry),
      .walk_entry_next_i(walk_entry_next),
      .row_len_i        (row_len),
      .row_share_i      (row_share),
      .kill_o           (rec_kill),
      .busy_o           (rec_busy),
      .busy_next_o      (rec_busy_next),
      .restore_o        (rec_restore),
      .restore_id_o     (rec_restore_id),
      .undo_valid_o     (undo_valid),
      .undo_fp_o        (undo_fp),
      .undo_arch_o      (undo_arch),
      .undo_preg_o      (undo_preg),
      .int_return_o     (int_return),
      .fp_return_o      (fp_return),
      .unshare_valid_o  (unshare_valid),
      .unshare_fp_o     (unshare_fp),
      .unshare_preg_o   (unshare_preg),
      .unshare_count_o  (unshare_count),
      .copy_o           (rec_copy),
      .cut_o            (cut),
      .cut_row_o        (cut_row),
      .cut_len_o        (cut_len),
      .walk_cycle_o     (rec_walk_cycle),
      .mismatch_o       (mismatch)
  );

  // BYPASS PREDICTION
  if (Cfg.MemByp) begin : gen_pred
    rmr_bypass_pred #(
        .Cfg        (Cfg),
        .pred_info_t(pred_info_t),
        .train_req_t(train_req_t)
    ) u_bypass_pred (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .lookup_i        (lookup),
        .lookup_first_i  (lookup_first),
        .lookup_load_i   (lookup_load),
        .lookup_pc_i     (lookup_pc),
        .lookup_history_i(lookup_history),
        .r1_row_i        (r1_row),
        .pred_valid_o    (pred_valid),
        .pred_confident_o(pred_confident),
        .pred_info_o     (pred_info),
        .pred_row_o      (pred_row),
        .train_valid_i   (train_valid),
        .train_req_i     (train_req),
        .train_dropped_o (pred_train_dropped)
    );

    assign train_dropped = commit_train_dropped + pred_train_dropped;
  end else begin : gen_no_pred
    logic pred_unused;  // lookups and training that no predictor takes

    assign pred_unused = ^{lookup, lookup_first, lookup_load, lookup_pc, lookup_history, r1_row,
                           train_valid, train_req, commit_train_dropped, pred_train_dropped};
    assign pred_valid = 1'b0;
    assign pred_confident = 1'b0;
    assign pred_info = '0;
    assign pred_row = '0;
    assign pred_train_dropped = '0;
    assign train_dropped = '0;
  end

  // SHARING
  if (Sharing) begin : gen_share
    rmr_share_buffer #(
        .Cfg(Cfg)
    ) u_share_buffer (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .share_valid_i   (share_valid),
        .share_fp_i      (share_fp),
        .share_preg_i    (share_preg),
        .share_new_i     (share_new),
        .share_joined_i  (share_joined),
        .share_tag_i     (share_tag),
        .share_count_i   (share_count),
        .share_capture_i (share_capture),
        .share_bypass_i  (share_bypass),
        .share_accept_o  (share_accept),
        .share_full_o    (share_full),
        .share_apply_i   (share_apply),
        .unshare_valid_i (unshare_valid),
        .unshare_fp_i    (unshare_fp),
        .unshare_preg_i  (unshare_preg),
        .unshare_count_i (unshare_count),
        .commit_valid_i  (share_commit_valid),
        .commit_fp_i     (share_commit_fp),
        .commit_preg_i   (share_commit_preg),
        .commit_release_o(share_commit_release),
        .retire_valid_i  (share_retire_valid),
        .retire_fp_i     (share_retire_fp),
        .retire_preg_i   (share_retire_preg),
        .zombie_valid_o  (zombie_valid),
        .zombie_fp_o     (zombie_fp),
        .zombie_preg_o   (zombie_preg),
        .zombie_taken_i  (zombie_taken),
        .snap_capture_i  (snap_capture),
        .snap_id_i       (snap_capture_id),
        .restore_i       (rec_restore),
        .restore_id_i    (rec_restore_id),
        .recovering_i    (rec_busy),
        .used_o          (share_used),
        .trim_o          (trim)
    );
  end else begin : gen_no_share
    logic share_unused;  // requests that no buffer takes

    assign share_unused = ^{share_valid, share_fp, share_preg, share_new, share_joined, share_tag, share_count,
                            share_capture, share_bypass, share_apply, unshare_valid, unshare_fp,
                            unshare_preg, unshare_count, share_commit_valid,
                            share_commit_fp, share_commit_preg, share_retire_valid,
                            share_retire_fp, share_retire_preg, zombie_taken};
    assign share_accept = '0;
    assign share_full = '0;
    assign share_commit_release = '1;
    assign zombie_valid = 1'b0;
    assign zombie_fp = 1'b0;
    assign zombie_preg = '0;
    assign share_used = '0;
    assign trim = 1'b0;
  end

  // STATUS
  always_comb begin
    status_o             = '0;
    status_o.int_free    = int_free_count;
    status_o.fp_free     = fp_free_count;
    status_o.rows_used   = rows_used;
    status_o.share_used  = share_used;
    status_o.recovering  = rec_busy;
    status_o.commit_busy = commit_busy;
  end

endmodule
