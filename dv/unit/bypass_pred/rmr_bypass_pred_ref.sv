package rmr_bypass_pred_ref;
  import rmr_pkg::*;

  localparam rmr_cfg_t Cfg = RmrCfgDefault;

  localparam int W = int'(Cfg.Width);
  localparam int R = int'(Cfg.RobRows);
  localparam int RowBits = int'(rmr_row_bits(Cfg));
  localparam int SlotBits = int'(rmr_slot_bits(Cfg));
  localparam int DistBits = int'(rmr_dist_bits(Cfg));
  localparam int SeqBits = int'(rmr_seq_bits(Cfg));
  localparam int SeqRowBits = int'(Cfg.SeqRowBits);
  localparam int CountBits = int'(rmr_count_bits(Cfg));
  localparam int PcBits = int'(Cfg.PcBits);
  localparam int HistBits = int'(Cfg.HistBits);
  localparam int AddrBits = int'(Cfg.AddrBits);
  localparam int TagBits = int'(Cfg.PredTagBits);
  localparam int BaseEntries = int'(Cfg.PredBaseEntries);
  localparam int TagEntries = int'(Cfg.PredTagEntries);
  localparam int SdtEntries = int'(Cfg.SdtEntries);
  localparam int BaseIndexBits = $clog2(BaseEntries);
  localparam int TagIndexBits = $clog2(TagEntries);
  localparam int SdtIndexBits = $clog2(SdtEntries);
  localparam int ShortHist = int'(Cfg.PredShortHist);
  localparam int LongHist = int'(Cfg.PredLongHist);
  localparam int SeqRows = 1 << SeqRowBits;
  localparam int TableWords = (BaseEntries > TagEntries) ? BaseEntries : TagEntries;
  localparam int Tables = 3;
  localparam int MaxConf = 3;

  // One word of each macro at each edge, so the 128-word distance table macros set the length.
  // The first word is written at the first edge with reset high, which ends the cycle before
  // cycle 0, so the sweep holds for cycles 0 to 126.
  localparam int SweepCycles = 127;

  // PORT TYPES
  typedef struct packed {
    logic                lookup;
    rmr_provider_e       provider;
    logic [1:0]          conf;
    logic [DistBits-1:0] dist_row;
    logic [SlotBits-1:0] dist_slot;
    logic                mismatch;
  } pred_info_t;

  typedef struct packed {
    logic                load_valid;
    logic                load_fp;
    logic [SeqBits-1:0]  load_seq;
    logic [PcBits-1:0]   load_pc;
    logic [AddrBits-1:0] load_addr;
    logic [HistBits-1:0] history;
    pred_info_t          info;
    logic                store_valid;
    logic                store_wide;
    logic                store_fp;
    logic [SeqBits-1:0]  store_seq;
    logic [AddrBits-1:0] store_addr;
    logic                store_younger;
    logic                store_dropped;
    logic [SeqBits-1:0]  dropped_seq;
  } train_req_t;

  // MODEL TYPES
  typedef struct {
    bit valid;
    int tag;
    int row;
    int slot;
    int conf;
  } table_entry_t;

  typedef struct {
    bit valid;
    bit load;
    bit fp;
    int row;
    int slot;
  } sdt_entry_t;

  typedef struct {
    int           table_id;
    int           index;
    table_entry_t entry;
  } table_write_t;

  typedef struct {
    bit lookup;
    int provider;
    int conf;
    int row;
    int slot;
    bit mismatch;
  } info_t;

  typedef struct {
    bit    load_valid;
    bit    load_fp;
    int    load_row;
    int    load_slot;
    int    load_pc;
    int    load_addr;
    int    history;
    info_t info;
    bit    store_valid;
    bit    store_wide;
    bit    store_fp;
    int    store_row;
    int    store_slot;
    int    store_addr;
    bit    store_younger;
    bit    store_dropped;
    int    dropped_row;
    int    dropped_slot;
  } request_t;

  // CONVERSIONS
  function automatic pred_info_t info_to_port(info_t info);
    pred_info_t port;
    port.lookup    = info.lookup;
    port.provider  = rmr_provider_e'(info.provider[1:0]);
    port.conf      = info.conf[1:0];
    port.dist_row  = info.row[DistBits-1:0];
    port.dist_slot = info.slot[SlotBits-1:0];
    port.mismatch  = info.mismatch;
    return port;
  endfunction

  function automatic train_req_t request_to_port(request_t request);
    train_req_t port;
    port.load_valid    = request.load_valid;
    port.load_fp       = request.load_fp;
    port.load_seq      = {request.load_row[SeqRowBits-1:0], request.load_slot[SlotBits-1:0]};
    port.load_pc       = request.load_pc[PcBits-1:0];
    port.load_addr     = request.load_addr[AddrBits-1:0];
    port.history       = request.history[HistBits-1:0];
    port.info          = info_to_port(request.info);
    port.store_valid   = request.store_valid;
    port.store_wide    = request.store_wide;
    port.store_fp      = request.store_fp;
    port.store_seq     = {request.store_row[SeqRowBits-1:0], request.store_slot[SlotBits-1:0]};
    port.store_addr    = request.store_addr[AddrBits-1:0];
    port.store_younger = request.store_younger;
    port.store_dropped = request.store_dropped;
    port.dropped_seq   = {request.dropped_row[SeqRowBits-1:0], request.dropped_slot[SlotBits-1:0]};
    return port;
  endfunction

  function automatic string info_text(info_t info);
    return $sformatf(
        "lookup %0d provider %0d conf %0d dist (%0d,%0d) mismatch %0d",
        info.lookup,
        info.provider,
        info.conf,
        info.row,
        info.slot,
        info.mismatch
    );
  endfunction

  function automatic string request_text(request_t request);
    string text;
    text = "";
    if (request.load_valid) begin
      text = $sformatf(
          "load fp %0d seq (%0d,%0d) pc %h addr %h hist %h [%s]",
          request.load_fp,
          request.load_row,
          request.load_slot,
          request.load_pc,
          request.load_addr,
          request.history,
          info_text(
              request.info
          )
      );
    end
    if (request.store_valid) begin
      text = {
        text,
        $sformatf(
            " store wide %0d fp %0d seq (%0d,%0d) addr %h younger %0d",
            request.store_wide,
            request.store_fp,
            request.store_row,
            request.store_slot,
            request.store_addr,
            request.store_younger
        )
      };
    end
    if (request.store_dropped) begin
      text = {text, $sformatf(" dropped seq (%0d,%0d)", request.dropped_row, request.dropped_slot)};
    end
    return text;
  endfunction

  // HASHES
  function automatic int fold(int value, int width, int piece);
    int result;
    result = 0;
    for (int at = 0; at < width; at += piece) begin
      result ^= (value >> at) & ((1 << piece) - 1);
    end
    return result & ((1 << piece) - 1);
  endfunction

  function automatic int reverse(int value, int width);
    int result;
    result = 0;
    for (int b = 0; b < width; b++) begin
      if (value[b]) result |= 1 << (width - 1 - b);
    end
    return result;
  endfunction

  function automatic int history_of(int table_id, int history);
    int bits;
    bits = (table_id == 2) ? LongHist : ShortHist;
    return history & ((1 << bits) - 1);
  endfunction

  function automatic int table_index(int table_id, int pc, int history);
    int masked_pc;
    masked_pc = pc & ((1 << PcBits) - 1);
    if (table_id == 0) return fold(masked_pc, PcBits, BaseIndexBits);
    return fold(masked_pc ^ history_of(table_id, history), PcBits, TagIndexBits);
  endfunction

  function automatic int table_tag(int table_id, int pc, int history);
    int masked_pc;
    masked_pc = pc & ((1 << PcBits) - 1);
    return fold(
        masked_pc, PcBits, TagBits
    ) ^ reverse(
        fold(history_of(table_id, history), PcBits, TagBits), TagBits
    );
  endfunction

  function automatic int sdt_index(int addr);
    return fold(addr & ((1 << AddrBits) - 1), AddrBits, SdtIndexBits);
  endfunction

  // REFERENCE MODEL
  // The class lives in the package with its types, not in a file of its own name.
  /* verilator lint_off DECLFILENAME */
  // State after the last rising edge. step() takes the inputs of the cycle that the next edge
  // ends. The tables are those of the architecture document, Memory bypass.
  class pred_model;
    table_entry_t tables[Tables][TableWords];
    sdt_entry_t sdt[SdtEntries];
    table_write_t pending[$];  // table writes at the coming edge
    int age;  // cycles since reset, -1 in reset
    bit held_valid;
    info_t held;
    bit barrier_valid;  // youngest dropped store
    int barrier_row;
    int barrier_slot;
    int coverage[string];

    function new();
      reset();
    endfunction

    function void bump(string name, int amount = 1);
      if (coverage.exists(name)) coverage[name] += amount;
      else coverage[name] = amount;
    endfunction

    function int count(string name);
      return coverage.exists(name) ? coverage[name] : 0;
    endfunction

    // Table contents are unknown until the sweep ends, and nothing can observe them before.
    function void reset();
      for (int t = 0; t < Tables; t++) begin
        for (int i = 0; i < TableWords; i++) tables[t][i] = '{default: 0};
      end
      for (int i = 0; i < SdtEntries; i++) sdt[i] = '{default: 0};
      pending.delete();
      age = -1;
      held_valid = 1'b0;
      held = '{default: 0};
      barrier_valid = 1'b0;
      barrier_row = 0;
      barrier_slot = 0;
    endfunction

    function bit sweeping();
      return age < SweepCycles;
    endfunction

    // A first-group lookup that is made takes the port from the writes due at the coming edge.
    function bit first_wins(bit lookup, bit lookup_first, bit lookup_load);
      return lookup && lookup_first && lookup_load && age >= 0 && !sweeping()
          && pending.size() != 0;
    endfunction

    // Expected train_dropped_o in this cycle
    function int drops(bit lookup, bit lookup_first, bit lookup_load, bit train_valid,
                       request_t request);
      int total;
      total = int'(first_wins(lookup, lookup_first, lookup_load));
      if (!train_valid || age < 0) return total;
      if (sweeping()) return total + int'(request.load_valid) + int'(request.store_valid);
      if (request.load_valid && request.store_valid && bank_conflict(request)) total++;
      return total;
    endfunction

    function bit bank_conflict(request_t request);
      int load_index;
      int store_index;
      load_index  = sdt_index(request.load_addr);
      store_index = sdt_index(request.store_addr);
      return load_index[0] == store_index[0] && load_index != store_index;
    endfunction

    function info_t predict(int pc, int history);
      info_t result;
      int provider;
      provider = 0;
      for (int t = Tables - 1; t > 0; t--) begin
        table_entry_t entry;
        entry = tables[t][table_index(t, pc, history)];
        if (provider == 0 && entry.valid && entry.tag == table_tag(t, pc, history)) provider = t;
      end
      result.lookup   = 1'b1;
      result.provider = provider;
      result.conf     = tables[provider][table_index(provider, pc, history)].conf;
      result.row      = tables[provider][table_index(provider, pc, history)].row;
      result.slot     = tables[provider][table_index(provider, pc, history)].slot;
      result.mismatch = 1'b0;
      return result;
    endfunction

    function void write_table(int table_id, int pc, int history, int row, int slot, int conf);
      table_write_t write;
      write.table_id    = table_id;
      write.index       = table_index(table_id, pc, history);
      write.entry.valid = (table_id != 0);
      write.entry.tag   = (table_id != 0) ? table_tag(table_id, pc, history) : 0;
      write.entry.row   = row;
      write.entry.slot  = slot;
      write.entry.conf  = conf;
      pending.push_back(write);
    endfunction

    // Second training cycle: the provider's update and the allocation
    function void learn(request_t request, bit actual_valid, int actual_row, int actual_slot);
      info_t info;
      int provider;
      info = request.info;
      provider = info.provider;
      if (info.mismatch) begin
        bump("train_mismatch");
        if (info.conf != 0) begin
          write_table(provider, request.load_pc, request.history, info.row, info.slot, 0);
        end else begin
          bump("train_unchanged");
        end
      end else if (actual_valid && actual_row == info.row && actual_slot == info.slot) begin
        bump("train_equal");
        if (info.conf != MaxConf) begin
          write_table(provider, request.load_pc, request.history, info.row, info.slot,
                      info.conf + 1);
        end else begin
          bump("train_unchanged");
        end
      end else if (actual_valid) begin
        if (info.conf > 0) begin
          bump("train_differ_fall");
          write_table(provider, request.load_pc, request.history, info.row, info.slot,
                      info.conf - 1);
        end else begin
          bump("train_differ_replace");
          write_table(provider, request.load_pc, request.history, actual_row, actual_slot, 1);
        end
        if (provider != Tables - 1) begin
          bump($sformatf("allocate_%0d", provider + 1));
          write_table(provider + 1, request.load_pc, request.history, actual_row, actual_slot, 1);
        end
      end else begin
        bump("train_invalid");
        if (info.conf > 0) begin
          write_table(provider, request.load_pc, request.history, info.row, info.slot,
                      info.conf - 1);
        end else begin
          bump("train_unchanged");
        end
      end
    endfunction

    // First training cycle: distance table read and writes at the same edge
    function void train(request_t request);
      int load_index;
      int store_index;
      sdt_entry_t read;
      sdt_entry_t store_entry;
      sdt_entry_t load_entry;
      sdt_entry_t producer;
      bit load_writes;
      bit store_writes;
      bit actual_valid;
      int difference;
      bit use_barrier;
      int barrier_at_row;
      int barrier_at_slot;
      int barrier_difference;
      bit blocked;

      load_index = sdt_index(request.load_addr);
      store_index = sdt_index(request.store_addr);
      read = sdt[load_index];

      store_entry.valid = request.store_wide;
      store_entry.load = 1'b0;
      store_entry.fp = request.store_fp;
      store_entry.row = request.store_row;
      store_entry.slot = request.store_slot;
      load_entry.valid = 1'b1;
      load_entry.load = 1'b1;
      load_entry.fp = request.load_fp;
      load_entry.row = request.load_row;
      load_entry.slot = request.load_slot;

      load_writes = request.load_valid;
      store_writes = request.store_valid;
      if (request.load_valid && request.store_valid) begin
        if (load_index == store_index) begin
          bump("sdt_same_entry");
          load_writes  = !request.store_younger;
          store_writes = request.store_younger;
        end else if (load_index[0] == store_index[0]) begin
          bump(request.store_younger ? "sdt_bank_drop" : "sdt_bank_drop_older_store");
          load_writes = 1'b0;
        end else begin
          bump("sdt_both_write");
        end
      end
      if (store_writes) begin
        sdt[store_index] = store_entry;
        bump(request.store_wide ? "sdt_store_wide" : "sdt_store_narrow");
      end
      if (load_writes) sdt[load_index] = load_entry;

      // The register is read before this request's own dropped store updates it.
      use_barrier = barrier_valid;
      barrier_at_row = barrier_row;
      barrier_at_slot = barrier_slot;
      if (request.load_valid && request.store_dropped
          && request.dropped_slot < request.load_slot) begin
        use_barrier = 1'b1;
        barrier_at_row = request.dropped_row;
        barrier_at_slot = request.dropped_slot;
        bump("barrier_own");
      end
      if (request.store_dropped) begin
        barrier_valid = 1'b1;
        barrier_row   = request.dropped_row % SeqRows;
        barrier_slot  = request.dropped_slot;
        bump("barrier_update");
      end

      if (!request.load_valid) return;
      producer = read;
      blocked  = 1'b0;
      if (request.store_valid && !request.store_younger && store_index == load_index) begin
        producer = store_entry;
        bump("sdt_forward");
      end else if (use_barrier) begin
        difference = (request.load_row - producer.row + SeqRows) % SeqRows;
        barrier_difference = (request.load_row - barrier_at_row + SeqRows) % SeqRows;
        blocked = difference > barrier_difference
            || (difference == barrier_difference && producer.slot < barrier_at_slot);
        if (producer.valid && producer.fp == request.load_fp && difference <= R - 1) begin
          if (blocked) bump("barrier_blocks");
          else bump("barrier_passes");
          if (difference == barrier_difference) bump("barrier_same_row");
        end
      end
      difference = (request.load_row - producer.row + SeqRows) % SeqRows;
      actual_valid = !blocked && producer.valid && producer.fp == request.load_fp
          && difference <= R - 1 && (difference != 0 || producer.slot < request.load_slot);
      if (producer.valid && producer.fp == request.load_fp && difference > R - 1) bump("far");
      if (producer.valid && producer.fp != request.load_fp) bump("class_differs");
      if (producer.valid && producer.row > request.load_row) bump("row_wrap");
      if (actual_valid) bump(producer.load ? "actual_from_load" : "actual_from_store");
      if (request.info.lookup) learn(request, actual_valid, difference, producer.slot);
      else bump("train_no_lookup");
    endfunction

    // One rising edge out of reset
    function void step(bit lookup, bit lookup_first, bit lookup_load, int pc, int history,
                       bit train_valid, request_t request);
      if (lookup) begin
        held_valid = 1'b0;
        if (sweeping()) begin
          bump("lookup_in_sweep");
        end else if (!lookup_load) begin
          bump(lookup_first ? "first_no_load" : "lookup_no_load");
        end else if (pending.size() != 0 && lookup_first) begin
          bump("first_drops_writes");
          pending.delete();
          held_valid = 1'b1;
          held = predict(pc, history);
          bump("lookup_made");
          bump($sformatf("provider_%0d", held.provider));
          if (held.conf >= 2) bump("confident");
        end else if (pending.size() != 0) begin
          bump("lookup_abandoned");
        end else begin
          if (lookup_first) bump("first_no_writes");
          held_valid = 1'b1;
          held = predict(pc, history);
          bump("lookup_made");
          bump($sformatf("provider_%0d", held.provider));
          if (held_valid && held.conf >= 2) bump("confident");
        end
      end

      foreach (pending[k]) tables[pending[k].table_id][pending[k].index] = pending[k].entry;
      if (pending.size() != 0) bump("table_write_cycles");
      pending.delete();

      if (train_valid && age >= 0) begin
        if (sweeping()) bump("sweep_drop");
        else train(request);
      end
      if (age < SweepCycles) age++;
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
