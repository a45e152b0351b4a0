// Memory bypass predictor, with distance tables read at rename and trained at commit.
module rmr_bypass_pred
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgDefault,
    parameter type pred_info_t = logic,
    parameter type train_req_t = logic,
    localparam int unsigned RowBits = rmr_row_bits(Cfg),
    localparam int unsigned CountBits = rmr_count_bits(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          lookup_i,
    input  logic                          lookup_first_i,
    input  logic                          lookup_load_i,
    input  logic       [  Cfg.PcBits-1:0] lookup_pc_i,
    input  logic       [Cfg.HistBits-1:0] lookup_history_i,
    input  logic       [     RowBits-1:0] r1_row_i,
    output logic                          pred_valid_o,
    output logic                          pred_confident_o,
    output pred_info_t                    pred_info_o,
    output logic       [     RowBits-1:0] pred_row_o,

    input  logic                       train_valid_i,
    input  train_req_t                 train_req_i,
    output logic       [CountBits-1:0] train_dropped_o
);

  localparam int unsigned Rows = Cfg.RobRows;
  localparam int unsigned DistBits = rmr_dist_bits(Cfg);
  localparam int unsigned SlotBits = rmr_slot_bits(Cfg);
  localparam int unsigned SeqRowBits = Cfg.SeqRowBits;
  localparam int unsigned SeqBits = rmr_seq_bits(Cfg);
  localparam int unsigned TagBits = Cfg.PredTagBits;
  localparam int unsigned ConfBits = 2;
  localparam int unsigned BaseIndexBits = $clog2(Cfg.PredBaseEntries);
  localparam int unsigned TagIndexBits = $clog2(Cfg.PredTagEntries);
  localparam int unsigned SdtIndexBits = $clog2(Cfg.SdtEntries);
  localparam int unsigned HashBits = rmr_max(Cfg.PcBits, rmr_max(Cfg.HistBits, Cfg.AddrBits));

  // Store distance table in two banks by index bit 0, four entries a word
  localparam int unsigned SdtBanks = 2;
  localparam int unsigned SdtLanes = 4;
  localparam int unsigned LaneBits = $clog2(SdtLanes);
  localparam int unsigned SdtWords = Cfg.SdtEntries / (SdtBanks * SdtLanes);
  localparam int unsigned SdtWordBits = $clog2(SdtWords);

  if (Cfg.SdtEntries != 2 ** SdtIndexBits || SdtWords < 2) begin : g_sdt_size_check
    $error(
        "store distance table needs a power of two of at least %0d entries", 2 * SdtBanks * SdtLanes
    );
  end

  // Age sweep: row granules of at least R rows
  localparam int unsigned GranuleBits = $clog2(Rows);
  localparam int unsigned AgeBits = SeqRowBits - GranuleBits;
  localparam int unsigned AgeWaitBits = 2;

  if (AgeBits < 2) begin : g_age_check
    $error("sequence rows need two bits above the row count");
  end

  localparam int unsigned SweepWords = rmr_max(
      rmr_max(Cfg.PredBaseEntries, Cfg.PredTagEntries), SdtWords
  );
  localparam int unsigned SweepBits = $clog2(SweepWords);

  // ENTRIES
  typedef struct packed {
    logic [DistBits-1:0] row;
    logic [SlotBits-1:0] slot;
  } distance_t;

  typedef struct packed {
    distance_t           distance;
    logic [ConfBits-1:0] conf;
  } base_entry_t;

  typedef struct packed {
    logic                valid;
    logic [TagBits-1:0]  tag;
    distance_t           distance;
    logic [ConfBits-1:0] conf;
  } tagged_entry_t;

  typedef struct packed {
    logic                  valid;
    logic                  load;
    logic                  fp;
    logic [SeqRowBits-1:0] row;
    logic [SlotBits-1:0]   slot;
  } sdt_entry_t;

  localparam int unsigned SdtEntryBits = $bits(sdt_entry_t);
  localparam int unsigned SdtDataBits = SdtLanes * SdtEntryBits;

  typedef struct packed {
    logic [BaseIndexBits-1:0] base_index;
    logic [TagIndexBits-1:0]  short_index;
    logic [TagIndexBits-1:0]  long_index;
    logic [TagBits-1:0]       short_tag;
    logic [TagBits-1:0]       long_tag;
  } keys_t;

  // HASHES
  // Bit i lands on bit i mod width, which XORs the width-bit pieces from bit 0 up.
  function automatic logic [HashBits-1:0] fold(logic [HashBits-1:0] value, int unsigned width);
    logic [HashBits-1:0] folded;
    folded = '0;
    for (int unsigned i = 0; i < HashBits; i++) begin
      folded[i%width] ^= value[i];
    end
    return folded;
  endfunction

  function automatic logic [HashBits-1:0] low_bits(logic [HashBits-1:0] value, int unsigned count);
    logic [HashBits-1:0] kept;
    for (int unsigned i = 0; i < HashBits; i++) begin
      kept[i] = (i < count) && value[i];
    end
    return kept;
  endfunction

  function automatic logic [TagBits-1:0] reverse(logic [TagBits-1:0] value);
    logic [TagBits-1:0] reversed;
    for (int unsigned i = 0; i < TagBits; i++) begin
      reversed[i] = value[TagBits-1-i];
    end
    return reversed;
  endfunction

  function automatic keys_t table_keys(logic [Cfg.PcBits-1:0] pc, logic [Cfg.HistBits-1:0] history);
    logic  [HashBits-1:0] pc_wide;
    logic  [HashBits-1:0] short_history;
    logic  [HashBits-1:0] long_history;
    logic  [ TagBits-1:0] pc_tag;
    keys_t                keys;
    pc_wide = HashBits'(pc);
    short_history = low_bits(HashBits'(history), Cfg.PredShortHist);
    long_history = low_bits(HashBits'(history), Cfg.PredLongHist);
    pc_tag = TagBits'(fold(pc_wide, TagBits));
    keys.base_index = BaseIndexBits'(fold(pc_wide, BaseIndexBits));
    keys.short_index = TagIndexBits'(fold(pc_wide ^ short_history, TagIndexBits));
    keys.long_index = TagIndexBits'(fold(pc_wide ^ long_history, TagIndexBits));
    keys.short_tag = pc_tag ^ reverse(TagBits'(fold(short_history, TagBits)));
    keys.long_tag = pc_tag ^ reverse(TagBits'(fold(long_history, TagBits)));
    return keys;
  endfunction

  function automatic logic [SdtIndexBits-1:0] sdt_index(logic [Cfg.AddrBits-1:0] addr);
    return SdtIndexBits'(fold(HashBits'(addr), SdtIndexBits));
  endfunction

  // Row a distance back from the given row, modulo the row count
  function automatic logic [RowBits-1:0] row_back(logic [RowBits-1:0] row,
                                                  logic [DistBits-1:0] distance);
    logic [RowBits:0] difference;
    difference = {1'b0, row} - (RowBits + 1)'(distance);
    return difference[RowBits] ? RowBits'(difference + (RowBits + 1)'(Rows))
        : difference[RowBits-1:0];
  endfunction

  // RESET SWEEP
  // The sweep pointer goes on as the age pointer once the reset sweep ends.
  logic                 sweep_q;
  logic [SweepBits-1:0] sweep_word_q;
  logic [SweepBits-1:0] sweep_word_next;
  logic                 age_read;

  assign sweep_word_next = sweep_word_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_word_q <= '0;
    end else begin
      if (sweep_q) begin
        sweep_q <= sweep_word_q != SweepBits'(SweepWords - 1);
      end
      if (sweep_q || age_read) begin
        sweep_word_q <= sweep_word_next;
      end
    end
  end

  // TRAINING, FIRST CYCLE
  // The distance table is read at the load's index and written by the load and
  // the store at the same edge. The read returns the entry before the writes.
  logic                          train_go;
  logic                          load_valid;
  logic                          load_trains;
  logic                          load_read;
  logic                          load_read_lost;
  logic                          store_valid;
  logic       [SdtIndexBits-1:0] load_index;
  logic       [SdtIndexBits-1:0] store_index;
  logic       [  SeqRowBits-1:0] request_row;
  sdt_entry_t                    load_entry;
  sdt_entry_t                    store_entry;
  logic                          shared_bank;
  logic                          same_entry;
  logic                          load_write;
  logic                          store_write;
  logic                          bank_drop;
  logic                          forward;

  assign train_go = train_valid_i && !sweep_q;
  assign load_valid = train_go && train_req_i.load_valid;
  assign store_valid = train_go && train_req_i.store_valid;
  assign load_trains = load_valid && train_req_i.info.lookup;

  assign load_index = sdt_index(train_req_i.load_addr);
  assign store_index = sdt_index(train_req_i.store_addr);
  // Commit puts the load, the store and the dropped stores of a request in
  // one row, and fills the load's row in every request.
  assign request_row = train_req_i.load_seq[SlotBits+:SeqRowBits];

  assign load_entry = sdt_entry_t'({2'b11, train_req_i.load_fp, train_req_i.load_seq});
  // A narrower store leaves its entry invalid.
  assign store_entry = train_req_i.store_wide
      ? sdt_entry_t'({2'b10, train_req_i.store_fp, train_req_i.store_seq}) : '0;

  // One write a bank. On two entries of one bank the store writes and the
  // load is dropped, since a lost load entry only lengthens a later distance.
  // On one entry the younger writes.
  assign shared_bank = load_valid && store_valid && (load_index[0] == store_index[0]);
  assign same_entry = load_index == store_index;
  assign store_write = store_valid && (!shared_bank || !same_entry || train_req_i.store_younger);
  assign load_write = load_valid && (!shared_bank || (same_entry && !train_req_i.store_younger));
  assign bank_drop = shared_bank && !same_entry;

  // An older store of the same request is the load's producer.
  assign forward = load_valid && store_valid && !train_req_i.store_younger && same_entry;

  // A forwarded load needs no read. An age read that has waited its limit
  // takes the read ports, and the load then trains nothing.
  assign load_read = load_trains && !forward;
  assign load_read_lost = load_read && age_read;

  // AGE SWEEP
  // Sequence rows wrap, so every word is read in turn through the idle read
  // ports and its old entries are cleared at the next edge. Age is counted in
  // granules of 2^GranuleBits rows against the latest request. Once a whole
  // lap of the sweep has passed without a request every entry counts as old.
  logic                                 age_read_q;
  logic [AgeWaitBits-1:0]               age_wait_q;
  logic [    AgeBits-1:0]               now_granule_q;  // data, not reset
  logic [    AgeBits-1:0]               last_granule;
  logic                                 lap_request_q;  // a request in this lap
  logic [            1:0]               quiet_laps_q;
  logic [   SdtBanks-1:0]               age_hit_q;  // training wrote the word at the read
  logic [   SdtBanks-1:0][LaneBits-1:0] age_hit_lane_q;  // data, not reset
  logic [   SdtBanks-1:0]               age_hit;
  logic [   SdtBanks-1:0][LaneBits-1:0] age_hit_lane;
  logic [SdtWordBits-1:0]               age_word;
  logic [SdtWordBits-1:0]               clear_word;
  logic                                 lap_end;
  logic                                 expire_all;
  logic [   SdtBanks-1:0][SdtLanes-1:0] clear_lanes;
  logic [   SdtBanks-1:0]               clear;

  assign age_read     = !sweep_q && (!load_read || age_wait_q == '1);
  assign age_word     = SdtWordBits'(sweep_word_next);
  assign clear_word   = SdtWordBits'(sweep_word_q);
  assign lap_end      = age_read && age_word == '1;
  assign expire_all   = quiet_laps_q != '0;
  assign last_granule = now_granule_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_read_q    <= 1'b0;
      age_wait_q    <= '0;
      lap_request_q <= 1'b0;
      quiet_laps_q  <= '0;
      age_hit_q     <= '0;
    end else begin
      age_read_q <= age_read;
      age_hit_q  <= age_hit;
      if (age_read) begin
        age_wait_q <= '0;
      end else if (!sweep_q) begin
        age_wait_q <= age_wait_q + 1'b1;
      end
      lap_request_q <= !lap_end && (lap_request_q || train_go);
      if (train_go) begin
        quiet_laps_q <= '0;
      end else if (lap_end && !lap_request_q && quiet_laps_q != '1) begin
        quiet_laps_q <= quiet_laps_q + 1'b1;
      end
    end
  end

  // Data: a valid entry exists only after a request has set the granule.
  always_ff @(posedge clk_i) begin
    age_hit_lane_q <= age_hit_lane;
    if (train_go) begin
      now_granule_q <= request_row[SeqRowBits-1-:AgeBits];
    end
  end

  // BARRIER
  // Youngest store that commit dropped or the age sweep displaced. Its entry
  // may be stale, so a table entry older than it gives no distance. The
  // youngest dropped store of a request that is older than its load overrides
  // the register, and the youngest dropped store of any age updates it. Both
  // share the load's row, so the slots order them. The register is retired
  // once a request is R rows past it, or after two laps without a request, by
  // when the sweep has cleared every older entry.
  logic                  barrier_valid_q;
  logic [   SeqBits-1:0] barrier_q;  // data, not reset
  logic                  barrier_own;
  logic                  barrier_valid;
  logic                  barrier_set;
  logic                  barrier_retire;
  logic [  SlotBits-1:0] barrier_slot;
  logic [SeqRowBits-1:0] barrier_age;
  logic                  store_lost;

  assign barrier_set = train_go && (train_req_i.store_dropped || store_lost);
  assign barrier_retire = (train_go && barrier_age >= SeqRowBits'(Rows)) || quiet_laps_q[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_valid_q <= 1'b0;
    end else if (barrier_set) begin
      barrier_valid_q <= 1'b1;
    end else if (barrier_retire) begin
      barrier_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (barrier_set) begin
      barrier_q <= {
        request_row,
        store_lost ? train_req_i.store_seq[SlotBits-1:0] : train_req_i.dropped_seq[SlotBits-1:0]
      };
    end
  end

  assign barrier_own = train_req_i.older_dropped;
  assign barrier_valid = barrier_own || barrier_valid_q;
  assign barrier_slot = barrier_own ? train_req_i.older_seq[SlotBits-1:0] : barrier_q[SlotBits-1:0];
  assign barrier_age = barrier_own ? '0 : request_row - barrier_q[SlotBits+:SeqRowBits];

  // STORE DISTANCE TABLE
  logic [SdtBanks-1:0][SdtDataBits-1:0] sdt_read_data;
  logic [SdtBanks-1:0]                  load_lost;
  logic [SdtBanks-1:0]                  store_lost_bank;

  for (genvar bank = 0; bank < SdtBanks; bank++) begin : g_sdt_bank
    logic                          load_due;
    logic                          store_due;
    logic                          load_here;
    logic                          store_here;
    logic       [SdtIndexBits-1:1] write_index;  // bank bit left off
    sdt_entry_t                    write_entry;
    sdt_entry_t [    SdtLanes-1:0] age_entries;
    logic                          read;
    logic                          write;
    logic       [ SdtWordBits-1:0] read_word;
    logic       [ SdtWordBits-1:0] write_word;
    logic       [ SdtDataBits-1:0] write_data;
    logic       [ SdtDataBits-1:0] write_mask;

    // Old entries of the word read at the last edge, less the lane that
    // training wrote at that edge
    assign age_entries = sdt_read_data[bank];
    for (genvar lane = 0; lane < SdtLanes; lane++) begin : g_lane
      logic [AgeBits-1:0] granule;
      assign granule = age_entries[lane].row[SeqRowBits-1-:AgeBits];
      assign clear_lanes[bank][lane] = age_read_q && age_entries[lane].valid
          && (expire_all || (granule != now_granule_q && granule != last_granule))
          && !(age_hit_q[bank] && age_hit_lane_q[bank] == LaneBits'(lane));
    end
    assign clear[bank] = |clear_lanes[bank];

    // A clear takes the write port, and a training write of that edge is lost.
    assign load_due = load_write && (load_index[0] == 1'(bank));
    assign store_due = store_write && (store_index[0] == 1'(bank));
    assign load_here = load_due && !clear[bank];
    assign store_here = store_due && !clear[bank];
    assign load_lost[bank] = load_due && clear[bank];
    assign store_lost_bank[bank] = store_due && clear[bank];
    assign write_index = load_here ? load_index[SdtIndexBits-1:1] : store_index[SdtIndexBits-1:1];
    assign write_entry = load_here ? load_entry : store_entry;

    assign read = age_read || (load_read && (load_index[0] == 1'(bank)));
    assign read_word = age_read ? age_word : load_index[SdtIndexBits-1-:SdtWordBits];
    assign write = sweep_q || clear[bank] || load_here || store_here;

    always_comb begin
      if (sweep_q) begin
        write_word = SdtWordBits'(sweep_word_q);
      end else if (clear[bank]) begin
        write_word = clear_word;
      end else begin
        write_word = write_index[SdtIndexBits-1-:SdtWordBits];
      end
      write_data = (sweep_q || clear[bank]) ? '0 : {SdtLanes{write_entry}};
      for (int unsigned lane = 0; lane < SdtLanes; lane++) begin
        write_mask[lane*SdtEntryBits+:SdtEntryBits] = {SdtEntryBits{
            sweep_q || (clear[bank] ? clear_lanes[bank][lane]
            : write_index[1+:LaneBits] == LaneBits'(lane))}};
      end
    end

    assign age_hit[bank] = age_read && (load_here || store_here) && write_word == age_word;
    assign age_hit_lane[bank] = write_index[1+:LaneBits];

    rmr_ram_1r1w #(
        .Words(SdtWords),
        .Bits (SdtDataBits)
    ) u_ram (
        .clk_i       (clk_i),
        .read_i      (read),
        .read_addr_i (read_word),
        .read_data_o (sdt_read_data[bank]),
        .write_i     (write),
        .write_addr_i(write_word),
        .write_data_i(write_data),
        .write_mask_i(write_mask)
    );
  end

  assign store_lost = |store_lost_bank;

  // TRAINING, SECOND CYCLE
  // A forwarded store shares the load's row, so only its class and slot are
  // kept, and a barrier R rows or more back blocks no distance.
  typedef struct packed {
    rmr_provider_e       provider;
    logic [ConfBits-1:0] conf;
    logic [DistBits-1:0] dist_row;
    logic [SlotBits-1:0] dist_slot;
    logic                mismatch;
  } train_info_t;

  typedef struct packed {
    logic                    load_fp;
    logic [SeqRowBits-1:0]   load_row;
    logic [SlotBits-1:0]     load_slot;
    logic [Cfg.PcBits-1:0]   pc;
    logic [Cfg.HistBits-1:0] history;
    train_info_t             info;
    logic                    bank;
    logic [LaneBits-1:0]     lane;
    logic                    forward;
    logic                    forward_wide;
    logic                    forward_fp;
    logic [SlotBits-1:0]     forward_slot;
    logic                    barrier_valid;
    logic [DistBits-1:0]     barrier_age;
    logic [SlotBits-1:0]     barrier_slot;
  } train_stage_t;

  logic         t2_q;
  train_stage_t t2_q_data;  // data, not reset, loaded in every cycle
  train_stage_t t2_d_data;

  always_comb begin
    t2_d_data.load_fp = train_req_i.load_fp;
    {t2_d_data.load_row, t2_d_data.load_slot} = train_req_i.load_seq;
    t2_d_data.pc = train_req_i.load_pc;
    t2_d_data.history = train_req_i.history;
    t2_d_data.info = '{
        provider: train_req_i.info.provider,
        conf: train_req_i.info.conf,
        dist_row: train_req_i.info.dist_row,
        dist_slot: train_req_i.info.dist_slot,
        mismatch: train_req_i.info.mismatch
    };
    t2_d_data.bank = load_index[0];
    t2_d_data.lane = load_index[1+:LaneBits];
    t2_d_data.forward = forward;
    t2_d_data.forward_wide = train_req_i.store_wide;
    t2_d_data.forward_fp = train_req_i.store_fp;
    t2_d_data.forward_slot = train_req_i.store_seq[SlotBits-1:0];
    t2_d_data.barrier_valid = barrier_valid && barrier_age < SeqRowBits'(Rows);
    t2_d_data.barrier_age = DistBits'(barrier_age);
    t2_d_data.barrier_slot = barrier_slot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q <= 1'b0;
    end else begin
      t2_q <= load_trains && !load_read_lost;
    end
  end

  always_ff @(posedge clk_i) begin
    t2_q_data <= t2_d_data;
  end

  // Actual distance
  sdt_entry_t [  SdtLanes-1:0] read_entries;
  sdt_entry_t                  producer;
  logic       [SeqRowBits-1:0] seq_difference;
  logic                        before_barrier;
  logic                        actual_valid;
  distance_t                   actual;

  assign read_entries = sdt_read_data[t2_q_data.bank];
  always_comb begin
    producer = read_entries[t2_q_data.lane];
    if (t2_q_data.forward) begin
      producer = '{
          valid: t2_q_data.forward_wide,
          load: 1'b0,
          fp: t2_q_data.forward_fp,
          row: t2_q_data.load_row,
          slot: t2_q_data.forward_slot
      };
    end
  end
  assign seq_difference = t2_q_data.load_row - producer.row;
  assign before_barrier = t2_q_data.barrier_valid && !t2_q_data.forward
      && (seq_difference > SeqRowBits'(t2_q_data.barrier_age)
      || (seq_difference == SeqRowBits'(t2_q_data.barrier_age)
      && producer.slot < t2_q_data.barrier_slot));
  assign actual_valid   = producer.valid && (producer.fp == t2_q_data.load_fp)
      && (seq_difference < SeqRowBits'(Rows))
      && (seq_difference != '0 || producer.slot < t2_q_data.load_slot) && !before_barrier;
  assign actual = '{row: DistBits'(seq_difference), slot: producer.slot};

  // Table update
  keys_t                        train_keys;
  rmr_provider_e                provider;
  logic          [ConfBits-1:0] conf;
  distance_t                    predicted;
  distance_t                    new_distance;
  logic          [ConfBits-1:0] new_conf;
  logic                         provider_write;
  logic                         allocate;

  assign train_keys = table_keys(t2_q_data.pc, t2_q_data.history);
  assign provider   = t2_q_data.info.provider;
  assign conf       = t2_q_data.info.conf;
  assign predicted  = '{row: t2_q_data.info.dist_row, slot: t2_q_data.info.dist_slot};

  // The provider is written only when its entry changes. A wrong distance
  // always takes an entry in the next longer table.
  always_comb begin
    new_distance   = predicted;
    new_conf       = conf;
    provider_write = 1'b0;
    allocate       = 1'b0;
    if (t2_q_data.info.mismatch) begin
      new_conf       = '0;
      provider_write = conf != '0;
    end else if (actual_valid && actual == predicted) begin
      new_conf       = conf + ConfBits'(conf != '1);
      provider_write = conf != '1;
    end else if (actual_valid) begin
      if (conf != '0) begin
        new_conf = conf - 1'b1;
      end else begin
        new_distance = actual;
        new_conf = ConfBits'(1);
      end
      provider_write = 1'b1;
      allocate       = provider != RmrProviderLong;
    end else if (conf != '0) begin
      new_conf       = conf - 1'b1;
      provider_write = 1'b1;
    end
    provider_write &= t2_q;
    allocate &= t2_q;
  end

  logic          base_due;
  logic          short_due;
  logic          long_due;
  logic          write_due;
  logic          first_go;
  logic          base_write;
  logic          short_write;
  logic          long_write;
  logic          table_write;
  base_entry_t   base_update;
  tagged_entry_t short_update;
  tagged_entry_t long_update;

  assign base_due = provider_write && provider == RmrProviderBase;
  assign short_due = (provider_write && provider == RmrProviderShort)
      || (allocate && provider == RmrProviderBase);
  assign long_due = (provider_write && provider == RmrProviderLong)
      || (allocate && provider == RmrProviderShort);
  assign write_due = base_due || short_due || long_due;

  // The first group after a mismatch keeps its lookup, and the training
  // writes of that cycle are lost, so that its mark reaches the provider.
  assign first_go = lookup_i && lookup_first_i && lookup_load_i && !sweep_q;
  assign base_write = base_due && !first_go;
  assign short_write = short_due && !first_go;
  assign long_write = long_due && !first_go;
  assign table_write = base_write || short_write || long_write;

  assign base_update = '{distance: new_distance, conf: new_conf};
  assign short_update = (provider == RmrProviderShort) ?
      '{valid: 1'b1, tag: train_keys.short_tag, distance: new_distance, conf: new_conf}
      : '{valid: 1'b1, tag: train_keys.short_tag, distance: actual, conf: ConfBits'(1)};
  assign long_update = (provider == RmrProviderLong) ?
      '{valid: 1'b1, tag: train_keys.long_tag, distance: new_distance, conf: new_conf}
      : '{valid: 1'b1, tag: train_keys.long_tag, distance: actual, conf: ConfBits'(1)};

  // A load is counted once, whichever of its accesses was lost.
  assign train_dropped_o = ((train_valid_i && sweep_q)
      ? CountBits'(train_req_i.load_valid) + CountBits'(train_req_i.store_valid) : '0)
      + CountBits'(bank_drop || load_read_lost || (|load_lost)) + CountBits'(store_lost)
      + CountBits'(first_go && write_due);

  // PREDICTOR TABLES
  // A lookup gives way to any training write, because the tables are read
  // together and each has one port. The first group after a mismatch is the
  // exception.
  keys_t         lookup_keys;
  logic          lookup_go;
  base_entry_t   base_read;
  tagged_entry_t short_read;
  tagged_entry_t long_read;

  assign lookup_keys = table_keys(lookup_pc_i, lookup_history_i);
  assign lookup_go   = lookup_i && lookup_load_i && !sweep_q && (lookup_first_i || !write_due);

  logic                              base_ce;
  logic                              base_we;
  logic          [BaseIndexBits-1:0] base_addr;
  base_entry_t                       base_wdata;
  logic                              short_ce;
  logic                              short_we;
  logic          [ TagIndexBits-1:0] short_addr;
  tagged_entry_t                     short_wdata;
  logic                              long_ce;
  logic                              long_we;
  logic          [ TagIndexBits-1:0] long_addr;
  tagged_entry_t                     long_wdata;

  always_comb begin
    base_ce     = sweep_q || lookup_go || base_write;
    base_we     = sweep_q || base_write;
    base_addr   = base_write ? train_keys.base_index : lookup_keys.base_index;
    base_wdata  = base_update;
    short_ce    = sweep_q || lookup_go || short_write;
    short_we    = sweep_q || short_write;
    short_addr  = short_write ? train_keys.short_index : lookup_keys.short_index;
    short_wdata = short_update;
    long_ce     = sweep_q || lookup_go || long_write;
    long_we     = sweep_q || long_write;
    long_addr   = long_write ? train_keys.long_index : lookup_keys.long_index;
    long_wdata  = long_update;
    if (sweep_q) begin
      base_addr   = BaseIndexBits'(sweep_word_q);
      base_wdata  = '0;
      short_addr  = TagIndexBits'(sweep_word_q);
      short_wdata = '0;
      long_addr   = TagIndexBits'(sweep_word_q);
      long_wdata  = '0;
    end
  end

  rmr_ram_sp #(
      .Words(Cfg.PredBaseEntries),
      .Bits ($bits(base_entry_t))
  ) u_base_table (
      .clk_i  (clk_i),
      .ce_i   (base_ce),
      .we_i   (base_we),
      .addr_i (base_addr),
      .wdata_i(base_wdata),
      .rdata_o(base_read)
  );

  rmr_ram_sp #(
      .Words(Cfg.PredTagEntries),
      .Bits ($bits(tagged_entry_t))
  ) u_short_table (
      .clk_i  (clk_i),
      .ce_i   (short_ce),
      .we_i   (short_we),
      .addr_i (short_addr),
      .wdata_i(short_wdata),
      .rdata_o(short_read)
  );

  rmr_ram_sp #(
      .Words(Cfg.PredTagEntries),
      .Bits ($bits(tagged_entry_t))
  ) u_long_table (
      .clk_i  (clk_i),
      .ce_i   (long_ce),
      .we_i   (long_we),
      .addr_i (long_addr),
      .wdata_i(long_wdata),
      .rdata_o(long_read)
  );

  // LOOKUP
  // The tables answer in the first R1 cycle. The result is kept in a hold
  // register from then on, since a training write leaves the outputs undefined.
  typedef struct packed {
    rmr_provider_e       provider;
    logic [ConfBits-1:0] conf;
    distance_t           distance;
  } lookup_t;

  logic                  look_q;  // tables were read at the last edge
  logic                  valid_q;
  logic    [TagBits-1:0] short_tag_q;
  logic    [TagBits-1:0] long_tag_q;
  lookup_t               hold_q;

  logic                  short_hit;
  logic                  long_hit;
  lookup_t               live;
  lookup_t               current;
  logic    [RowBits-1:0] base_row;
  logic    [RowBits-1:0] short_row;
  logic    [RowBits-1:0] long_row;
  logic    [RowBits-1:0] live_row;

  assign short_hit = short_read.valid && (short_read.tag == short_tag_q);
  assign long_hit  = long_read.valid && (long_read.tag == long_tag_q);

  // Candidate rows are formed beside the tag compares and picked by the hits.
  assign base_row  = row_back(r1_row_i, base_read.distance.row);
  assign short_row = row_back(r1_row_i, short_read.distance.row);
  assign long_row  = row_back(r1_row_i, long_read.distance.row);

  always_comb begin
    if (long_hit) begin
      live     = '{provider: RmrProviderLong, conf: long_read.conf, distance: long_read.distance};
      live_row = long_row;
    end else if (short_hit) begin
      live = '{provider: RmrProviderShort, conf: short_read.conf, distance: short_read.distance};
      live_row = short_row;
    end else begin
      live     = '{provider: RmrProviderBase, conf: base_read.conf, distance: base_read.distance};
      live_row = base_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q  <= 1'b0;
      valid_q <= 1'b0;
      hold_q  <= '0;
    end else begin
      look_q <= lookup_go;
      if (lookup_i) begin
        valid_q <= lookup_go;
        hold_q  <= '0;
      end else if (look_q) begin
        hold_q <= live;
      end
    end
  end

  // Loaded in every cycle, and read only in the cycle after a lookup
  always_ff @(posedge clk_i) begin
    short_tag_q <= lookup_keys.short_tag;
    long_tag_q  <= lookup_keys.long_tag;
  end

  assign current = look_q ? live : hold_q;

  always_comb begin
    pred_info_o           = '0;
    pred_info_o.lookup    = valid_q;
    pred_info_o.provider  = current.provider;
    pred_info_o.conf      = current.conf;
    pred_info_o.dist_row  = current.distance.row;
    pred_info_o.dist_slot = current.distance.slot;
    pred_info_o.mismatch  = 1'b0;
  end

  assign pred_valid_o     = valid_q;
  assign pred_confident_o = valid_q && current.conf[ConfBits-1];
  assign pred_row_o       = look_q ? live_row : row_back(r1_row_i, hold_q.distance.row);

  // UNUSED
  logic unused_load_bit;
  assign unused_load_bit = producer.load;

  // ASSERTIONS
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({lookup_i, train_valid_i}));

  a_first_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_i |-> !$isunknown(lookup_first_i));

  a_lookup_only_without_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_go |-> !table_write && !sweep_q);

  a_look_is_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) look_q |-> valid_q);

  a_r1_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q |-> {1'b0, r1_row_i} < (RowBits + 1)'(Rows))
  else $error("R1 row %0d out of range", r1_row_i);

  // Training writes only distances below the row count, and the sweep writes zero.
  a_table_distance_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    look_q |-> {1'b0, base_read.distance.row} < (DistBits + 1)'(Rows)
        && {1'b0, short_read.distance.row} < (DistBits + 1)'(Rows)
        && {1'b0, long_read.distance.row} < (DistBits + 1)'(Rows))
  else $error("table holds a distance past the row count");

  a_pred_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q |-> {1'b0, pred_row_o} < (RowBits + 1)'(Rows));

  a_train_provider :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    t2_q |-> provider inside {RmrProviderBase, RmrProviderShort, RmrProviderLong})
  else $error("training names provider %0d", provider);

  a_train_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_trains |-> {1'b0, train_req_i.info.dist_row} < (DistBits + 1)'(Rows))
  else $error("training carries distance row %0d", train_req_i.info.dist_row);

  a_train_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_valid_i |-> (!train_req_i.load_valid
        || {1'b0, train_req_i.load_seq[SlotBits-1:0]} < (SlotBits + 1)'(Cfg.Width))
        && (!train_req_i.store_valid
        || {1'b0, train_req_i.store_seq[SlotBits-1:0]} < (SlotBits + 1)'(Cfg.Width)));

  a_first_lookup_made :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_go |-> lookup_go);

  a_dropped_store_not_trained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_go && train_req_i.store_dropped && train_req_i.store_valid
        |-> train_req_i.dropped_seq != train_req_i.store_seq);

  a_age_read_waits_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sweep_q && age_wait_q == '1 |-> age_read);

  a_clear_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear != '0 |-> !sweep_q && age_read_q);

  a_request_in_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_go |-> (!train_req_i.store_valid
        || train_req_i.store_seq[SlotBits+:SeqRowBits] == request_row)
        && (!train_req_i.store_dropped
        || train_req_i.dropped_seq[SlotBits+:SeqRowBits] == request_row))
  else $error("training request spans more than one row");

  a_older_dropped_before_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    train_go && train_req_i.older_dropped |-> train_req_i.load_valid && train_req_i.store_dropped
        && train_req_i.older_seq[SlotBits-1:0] < train_req_i.load_seq[SlotBits-1:0]
        && train_req_i.older_seq[SlotBits-1:0] <= train_req_i.dropped_seq[SlotBits-1:0]
        && train_req_i.older_seq[SlotBits+:SeqRowBits] == request_row);

  a_one_writer_a_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_write && store_write && load_index[0] == store_index[0]));

endmodule
