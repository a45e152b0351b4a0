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

  // Distance table layout: index bit 0 is the bank, the next two the lane, the rest the word.
  localparam int SdtBanks = 2;
  localparam int SdtLanes = 4;
  localparam int SdtWords = SdtEntries / (SdtBanks * SdtLanes);

  // Age sweep: row granules, the wait limit of an age read and the count of laps without a
  // request
  localparam int GranuleBits = $clog2(R);
  localparam int AgeMask = (1 << (SeqRowBits - GranuleBits)) - 1;
  localparam int AgeWaitMax = 3;
  localparam int QuietLapsMax = 3;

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
    logic                older_dropped;
    logic [SeqBits-1:0]  older_seq;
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
    bit    older_dropped;  // a dropped store older than the load
    int    older_slot;  // youngest of those, in the load's row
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
    port.older_dropped = request.older_dropped;
    port.older_seq     = {request.load_row[SeqRowBits-1:0], request.older_slot[SlotBits-1:0]};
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
    if (request.older_dropped) begin
      text = {text, $sformatf(" older dropped slot %0d", request.older_slot)};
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
    int age_word;  // next word that the age sweep reads
    int age_wait;
    bit age_read_last;  // a word was read for its age at the last edge
    sdt_entry_t age_seen[SdtBanks][SdtLanes];
    bit age_hit[SdtBanks];  // training wrote that word at the same edge
    int age_hit_lane[SdtBanks];
    int now_granule;
    bit lap_request;  // a request in the current lap
    int quiet_laps;  // laps without a request, saturating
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
      age_word = 1 % SdtWords;
      age_wait = 0;
      age_read_last = 1'b0;
      for (int b = 0; b < SdtBanks; b++) begin
        age_hit[b] = 1'b0;
        age_hit_lane[b] = 0;
        for (int l = 0; l < SdtLanes; l++) age_seen[b][l] = '{default: 0};
      end
      now_granule = 0;
      lap_request = 1'b0;
      quiet_laps  = 0;
    endfunction

    function int sdt_at(int word, int lane, int bank);
      return (word * SdtLanes + lane) * SdtBanks + bank;
    endfunction

    function bit forwards(request_t request);
      return request.load_valid && request.store_valid && !request.store_younger &&
          sdt_index(request.load_addr) == sdt_index(request.store_addr);
    endfunction

    // Age sweep decisions of the coming edge: whether a word is read for its age, whether that
    // read takes the port from the load, and which entries of the word read at the last edge
    // are cleared.
    function bit plan(bit train_valid, request_t request, output bit read_lost,
                      output bit clear[SdtBanks][SdtLanes]);
      bit active;
      bit load_read;
      bit age_read;
      active = age >= 0 && !sweeping();
      load_read = train_valid && active && request.load_valid && request.info.lookup &&
          !forwards(request);
      age_read = active && (!load_read || age_wait == AgeWaitMax);
      read_lost = load_read && age_read;
      for (int b = 0; b < SdtBanks; b++) begin
        for (int l = 0; l < SdtLanes; l++) begin
          sdt_entry_t seen;
          seen = age_seen[b][l];
          clear[b][l] = age_read_last && seen.valid
              && (quiet_laps != 0 || ((now_granule - (seen.row >> GranuleBits)) & AgeMask) >= 2)
              && !(age_hit[b] && age_hit_lane[b] == l);
        end
      end
      return age_read;
    endfunction

    function bit bank_cleared(bit clear[SdtBanks][SdtLanes], bit bank);
      bit any;
      any = 1'b0;
      for (int l = 0; l < SdtLanes; l++) any |= clear[bank][l];
      return any;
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
    // A load is counted once, whichever of its accesses was lost.
    function int drops(bit lookup, bit lookup_first, bit lookup_load, bit train_valid,
                       request_t request);
      int total;
      bit read_lost;
      bit clear[SdtBanks][SdtLanes];
      bit load_writes;
      bit store_writes;
      bit load_lost;
      bit store_lost;
      bit conflict;
      bit load_bank;
      bit store_bank;
      total = int'(first_wins(lookup, lookup_first, lookup_load));
      if (!train_valid || age < 0) return total;
      if (sweeping()) return total + int'(request.load_valid) + int'(request.store_valid);
      void'(plan(train_valid, request, read_lost, clear));
      load_bank  = sdt_index(request.load_addr) % SdtBanks != 0;
      store_bank = sdt_index(request.store_addr) % SdtBanks != 0;
      writers(request, load_writes, store_writes);
      conflict   = request.load_valid && request.store_valid && bank_conflict(request);
      load_lost  = load_writes && bank_cleared(clear, load_bank);
      store_lost = store_writes && bank_cleared(clear, store_bank);
      total += int'(conflict || read_lost || load_lost) + int'(store_lost);
      return total;
    endfunction

    // Distance table writes of a request before the age sweep takes any port
    function void writers(request_t request, output bit load_writes, output bit store_writes);
      int load_index;
      int store_index;
      load_index   = sdt_index(request.load_addr);
      store_index  = sdt_index(request.store_addr);
      load_writes  = request.load_valid;
      store_writes = request.store_valid;
      if (request.load_valid && request.store_valid) begin
        if (load_index == store_index) begin
          load_writes  = !request.store_younger;
          store_writes = request.store_younger;
        end else if (load_index[0] == store_index[0]) begin
          load_writes = 1'b0;
        end
      end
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
    function void train(request_t request, bit read_lost, bit clear[SdtBanks][SdtLanes],
                        output bit wrote[SdtBanks], output int wrote_index[SdtBanks],
                        output bit barrier_set);
      int load_index;
      int store_index;
      int request_row;
      sdt_entry_t read;
      sdt_entry_t store_entry;
      sdt_entry_t load_entry;
      sdt_entry_t producer;
      bit load_writes;
      bit store_writes;
      bit store_lost;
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
      for (int b = 0; b < SdtBanks; b++) begin
        wrote[b] = 1'b0;
        wrote_index[b] = 0;
      end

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

      writers(request, load_writes, store_writes);
      if (request.load_valid && request.store_valid) begin
        if (load_index == store_index) begin
          bump("sdt_same_entry");
        end else if (load_index[0] == store_index[0]) begin
          bump(request.store_younger ? "sdt_bank_drop" : "sdt_bank_drop_older_store");
        end else begin
          bump("sdt_both_write");
        end
      end

      // An age clear takes its bank's write port.
      store_lost = 1'b0;
      if (store_writes && bank_cleared(clear, store_index[0])) begin
        store_writes = 1'b0;
        store_lost   = 1'b1;
        bump("age_displaces_store");
      end
      if (load_writes && bank_cleared(clear, load_index[0])) begin
        load_writes = 1'b0;
        bump("age_displaces_load");
      end
      if (store_writes) begin
        sdt[store_index] = store_entry;
        wrote[store_index%SdtBanks] = 1'b1;
        wrote_index[store_index%SdtBanks] = store_index;
        bump(request.store_wide ? "sdt_store_wide" : "sdt_store_narrow");
      end
      if (load_writes) begin
        sdt[load_index] = load_entry;
        wrote[load_index%SdtBanks] = 1'b1;
        wrote_index[load_index%SdtBanks] = load_index;
      end

      // The register is read before this request's own dropped store updates it.
      use_barrier = barrier_valid;
      barrier_at_row = barrier_row;
      barrier_at_slot = barrier_slot;
      // Every sequence number of a request has the row of the load's field.
      request_row = request.load_row % SeqRows;
      // The youngest of its dropped stores that are older than the load bars it.
      if (request.load_valid && request.older_dropped) begin
        use_barrier = 1'b1;
        barrier_at_row = request_row;
        barrier_at_slot = request.older_slot;
        bump("barrier_own");
        if (request.dropped_slot > request.load_slot) bump("barrier_own_below_younger");
      end

      // A displaced store is younger than any store that commit dropped. Otherwise a request R
      // rows or more past the register retires it.
      barrier_set = request.store_dropped || store_lost;
      if (barrier_set) begin
        barrier_valid = 1'b1;
        barrier_row   = request_row;
        barrier_slot  = store_lost ? request.store_slot : request.dropped_slot;
        bump("barrier_update");
      end else if (barrier_valid && (request_row - barrier_row + SeqRows) % SeqRows >= R) begin
        barrier_valid = 1'b0;
        bump("barrier_retired");
      end

      if (!request.load_valid) return;
      producer = read;
      blocked  = 1'b0;
      if (forwards(request)) begin
        // The store of the same request shares the load's row.
        producer = store_entry;
        producer.row = request.load_row;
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
      if (read_lost) begin
        bump("age_read_takes_load");
        return;
      end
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

      age_edge(train_valid, request);
      if (age < SweepCycles) age++;
    endfunction

    // Distance table and age sweep at one edge. Training reads the table before the edge's
    // clears and writes, as does the age read.
    function void age_edge(bit train_valid, request_t request);
      bit age_read;
      bit read_lost;
      bit clear[SdtBanks][SdtLanes];
      bit wrote[SdtBanks];
      int wrote_index[SdtBanks];
      bit barrier_set;
      bit go;
      bit lap_end;
      int cleared_word;
      sdt_entry_t seen[SdtBanks][SdtLanes];

      go = train_valid && age >= 0 && !sweeping();
      age_read = plan(train_valid, request, read_lost, clear);
      for (int b = 0; b < SdtBanks; b++) begin
        wrote[b] = 1'b0;
        wrote_index[b] = 0;
        for (int l = 0; l < SdtLanes; l++) seen[b][l] = sdt[sdt_at(age_word, l, b)];
      end

      barrier_set = 1'b0;
      if (train_valid && age >= 0) begin
        if (sweeping()) bump("sweep_drop");
        else train(request, read_lost, clear, wrote, wrote_index, barrier_set);
      end

      cleared_word = (age_word + SdtWords - 1) % SdtWords;
      for (int b = 0; b < SdtBanks; b++) begin
        for (int l = 0; l < SdtLanes; l++) begin
          if (clear[b][l]) begin
            sdt[sdt_at(cleared_word, l, b)] = '{default: 0};
            bump(quiet_laps != 0 ? "age_clear_quiet" : "age_clear");
          end else if (age_read_last && age_hit[b] && age_hit_lane[b] == l) begin
            bump("age_lane_spared");
          end
        end
      end

      // After two laps without a request the sweep has cleared every entry older than the
      // barrier.
      if (!barrier_set && quiet_laps >= 2 && barrier_valid) begin
        barrier_valid = 1'b0;
        bump("barrier_retired_quiet");
      end

      age_read_last = age_read;
      for (int b = 0; b < SdtBanks; b++) begin
        age_hit[b] = age_read && wrote[b] && wrote_index[b] / (SdtBanks * SdtLanes) == age_word;
        age_hit_lane[b] = (wrote_index[b] / SdtBanks) % SdtLanes;
        for (int l = 0; l < SdtLanes; l++) age_seen[b][l] = seen[b][l];
      end
      lap_end = age_read && age_word == SdtWords - 1;
      if (age_read) begin
        if (age_wait != 0) bump("age_read_waited");
        age_word = (age_word + 1) % SdtWords;
        age_wait = 0;
      end else if (age >= 0 && !sweeping()) begin
        age_wait++;
      end
      if (read_lost) bump("age_read_forced");
      if (go) begin
        now_granule = (request.load_row % SeqRows) >> GranuleBits;
        quiet_laps  = 0;
      end else if (lap_end && !lap_request && quiet_laps < QuietLapsMax) begin
        quiet_laps++;
      end
      lap_request = !lap_end && (lap_request || go);
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
