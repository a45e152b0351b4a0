// Configuration, build constants and shared types of Remora-RAT.
package rmr_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned Width;            // slots per group and per ROB row
    int unsigned IntArchRegs;      // x0 included
    int unsigned FpArchRegs;
    int unsigned IntPhysRegs;      // p0 included
    int unsigned FpPhysRegs;
    int unsigned RobRows;
    int unsigned Snapshots;
    int unsigned ShareEntries;
    int unsigned CounterBits;
    int unsigned SharePorts;       // root registers a group can share, at most Width
    bit          MovElim;
    bit          MemByp;
    int unsigned PcBits;           // PC bits the predictor hashes
    int unsigned HistBits;         // global history from the front end
    int unsigned AddrBits;         // address bits the distance table hashes
    int unsigned PayloadBits;      // opaque front-end payload per slot
    int unsigned PredBaseEntries;
    int unsigned PredTagEntries;   // per tagged table
    int unsigned PredTagBits;
    int unsigned PredShortHist;
    int unsigned PredLongHist;
    int unsigned SdtEntries;       // store distance table
    int unsigned SeqRowBits;       // row part of a commit sequence number
  } rmr_cfg_t;

  // BUILDS
  localparam rmr_cfg_t RmrCfgDefault = '{
      Width: 6,
      IntArchRegs: 32,
      FpArchRegs: 32,
      IntPhysRegs: 224,
      FpPhysRegs: 192,
      RobRows: 42,
      Snapshots: 12,
      ShareEntries: 32,
      CounterBits: 3,
      SharePorts: 4,
      MovElim: 1'b1,
      MemByp: 1'b1,
      PcBits: 16,
      HistBits: 16,
      AddrBits: 16,
      PayloadBits: 16,
      PredBaseEntries: 64,
      PredTagEntries: 64,
      PredTagBits: 8,
      PredShortHist: 8,
      PredLongHist: 16,
      SdtEntries: 1024,
      SeqRowBits: 10
  };

  function automatic rmr_cfg_t rmr_with_features(rmr_cfg_t base, bit movelim, bit membyp);
    rmr_cfg_t cfg;
    cfg         = base;
    cfg.MovElim = movelim;
    cfg.MemByp  = membyp;
    return cfg;
  endfunction

  localparam rmr_cfg_t RmrCfgPlain = rmr_with_features(RmrCfgDefault, 1'b0, 1'b0);
  localparam rmr_cfg_t RmrCfgMovElim = rmr_with_features(RmrCfgDefault, 1'b1, 1'b0);
  localparam rmr_cfg_t RmrCfgMemByp = rmr_with_features(RmrCfgDefault, 1'b0, 1'b1);

  // Small enough for the proofs, so the register fields of the formal build
  // use only their low bits. Two ROB rows and two-bit counters bring a full
  // ROB, saturation and trim within a few cycles of reset.
  localparam rmr_cfg_t RmrCfgFormal = '{
      Width: 2,
      IntArchRegs: 4,
      FpArchRegs: 4,
      IntPhysRegs: 12,
      FpPhysRegs: 12,
      RobRows: 2,
      Snapshots: 2,
      ShareEntries: 4,
      CounterBits: 2,
      SharePorts: 1,
      MovElim: 1'b1,
      MemByp: 1'b1,
      PcBits: 4,
      HistBits: 4,
      AddrBits: 4,
      PayloadBits: 2,
      PredBaseEntries: 16,
      PredTagEntries: 16,
      PredTagBits: 4,
      PredShortHist: 2,
      PredLongHist: 4,
      SdtEntries: 16,
      SeqRowBits: 4
  };

  typedef enum int unsigned {
    RmrBuildDefault = 0,
    RmrBuildPlain   = 1,
    RmrBuildMovElim = 2,
    RmrBuildMemByp  = 3,
    RmrBuildFormal  = 4
  } rmr_build_e;

  function automatic rmr_cfg_t rmr_build_cfg(rmr_build_e build);
    case (build)
      RmrBuildPlain:   return RmrCfgPlain;
      RmrBuildMovElim: return RmrCfgMovElim;
      RmrBuildMemByp:  return RmrCfgMemByp;
      RmrBuildFormal:  return RmrCfgFormal;
      default:         return RmrCfgDefault;
    endcase
  endfunction

  // DERIVED WIDTHS
  function automatic int unsigned rmr_max(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned rmr_bits(int unsigned n);
    return (n > 1) ? $clog2(n) : 1;
  endfunction

  function automatic int unsigned rmr_preg_bits(rmr_cfg_t cfg);
    return rmr_bits(rmr_max(cfg.IntPhysRegs, cfg.FpPhysRegs));
  endfunction

  function automatic int unsigned rmr_arch_bits(rmr_cfg_t cfg);
    return rmr_bits(rmr_max(cfg.IntArchRegs, cfg.FpArchRegs));
  endfunction

  function automatic int unsigned rmr_row_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.RobRows);
  endfunction

  function automatic int unsigned rmr_slot_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.Width);
  endfunction

  // Holds 0 to Width.
  function automatic int unsigned rmr_count_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.Width + 1);
  endfunction

  function automatic int unsigned rmr_snap_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.Snapshots);
  endfunction

  // Holds 0 to RobRows.
  function automatic int unsigned rmr_row_count_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.RobRows + 1);
  endfunction

  // Holds 0 to the larger free-list size.
  function automatic int unsigned rmr_free_count_bits(rmr_cfg_t cfg);
    return rmr_bits(rmr_max(cfg.IntPhysRegs - 1, cfg.FpPhysRegs) + 1);
  endfunction

  function automatic int unsigned rmr_share_count_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.ShareEntries + 1);
  endfunction

  // Rename-side ports of the sharing buffer, one per root register of a group
  function automatic int unsigned rmr_share_ports(rmr_cfg_t cfg);
    return (cfg.SharePorts < cfg.Width) ? cfg.SharePorts : cfg.Width;
  endfunction

  function automatic int unsigned rmr_entry_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.ShareEntries);
  endfunction

  // The sharing buffer exists when either feature makes shares.
  function automatic bit rmr_sharing(rmr_cfg_t cfg);
    return cfg.MovElim | cfg.MemByp;
  endfunction

  // Row part of a predicted distance, 0 to RobRows - 1
  function automatic int unsigned rmr_dist_bits(rmr_cfg_t cfg);
    return rmr_bits(cfg.RobRows);
  endfunction

  // Commit sequence number: commit rows passed and the slot
  function automatic int unsigned rmr_seq_bits(rmr_cfg_t cfg);
    return cfg.SeqRowBits + rmr_slot_bits(cfg);
  endfunction

  // SORT OF A FEW BITS
  // Odd-even transposition sort of the low width bits, ones first, so bit k
  // of the result is set when more than k of them are. It counts late bits
  // as a thermometer in fewer levels than an adder and its decode.
  localparam int unsigned RmrSortBits = 32;

  function automatic logic [RmrSortBits-1:0] rmr_sort_ones(logic [RmrSortBits-1:0] bits,
                                                             int unsigned width);
    logic [RmrSortBits-1:0] sorted;
    logic high;
    logic low;
    sorted = bits;
    for (int step = 0; step < int'(width); step++) begin
      for (int k = step % 2; k + 1 < int'(width); k += 2) begin
        high = sorted[k] | sorted[k+1];
        low = sorted[k] & sorted[k+1];
        sorted[k] = high;
        sorted[k+1] = low;
      end
    end
    return sorted;
  endfunction

  // SHARED ENCODINGS
  typedef enum logic [2:0] {
    RmrMemNone       = 3'd0,
    RmrMemLd         = 3'd1,  // ld
    RmrMemFld        = 3'd2,  // fld
    RmrMemSd         = 3'd3,  // sd
    RmrMemFsd        = 3'd4,  // fsd
    RmrMemLoadOther  = 3'd5,  // narrower integer or FP load
    RmrMemStoreOther = 3'd6   // narrower integer or FP store
  } rmr_mem_e;

  // Memory kind kept in the rename log
  typedef enum logic [1:0] {
    RmrLogMemNone       = 2'd0,
    RmrLogMemLoad       = 2'd1,  // ld or fld with a destination
    RmrLogMemStore      = 2'd2,  // sd or fsd
    RmrLogMemStoreOther = 2'd3   // narrower store of either class
  } rmr_log_mem_e;

  typedef enum logic [1:0] {
    RmrProviderBase  = 2'd0,
    RmrProviderShort = 2'd1,
    RmrProviderLong  = 2'd2,
    RmrProviderNone  = 2'd3   // rename log only: the group was not looked up
  } rmr_provider_e;

  typedef enum logic {
    RmrFlushException = 1'b0,
    RmrFlushMismatch  = 1'b1
  } rmr_flush_e;

endpackage
