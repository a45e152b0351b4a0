module rmr_bypass_pred_tb;
  import rmr_pkg::*;
  import rmr_bypass_pred_ref::*;

  localparam int RandomRuns = 4;
  localparam int RandomCycles = 20000;
  localparam int Patterns = 8;
  localparam int Histories = 3;
  localparam int AddrPool = 6;

  rmr_bypass_pred_if pins ();

  initial begin
    pins.clk = 1'b0;
    forever #5 pins.clk = ~pins.clk;
  end

  /* verilator lint_off SYNCASYNCNET */
  // The unit's assertions read the reset in their disable clause.
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  assign rst_n = pins.rst_n;

  // DUT
  rmr_bypass_pred #(
      .Cfg        (Cfg),
      .pred_info_t(pred_info_t),
      .train_req_t(train_req_t)
  ) u_dut (
      .clk_i           (pins.clk),
      .rst_ni          (rst_n),
      .lookup_i        (pins.lookup),
      .lookup_first_i  (pins.lookup_first),
      .lookup_load_i   (pins.lookup_load),
      .lookup_pc_i     (pins.lookup_pc),
      .lookup_history_i(pins.lookup_history),
      .r1_row_i        (pins.r1_row),
      .pred_valid_o    (pins.pred_valid),
      .pred_confident_o(pins.pred_confident),
      .pred_info_o     (pins.pred_info),
      .pred_row_o      (pins.pred_row),
      .train_valid_i   (pins.train_valid),
      .train_req_i     (pins.train_req),
      .train_dropped_o (pins.train_dropped)
  );

  // BENCH
  // Stimulus, checks and tests live in a class, whose methods Verilator compiles as calls.
  // Inlined module tasks made the directed tests take minutes to build.
  /* verilator lint_off DECLFILENAME */
  class bench;
    virtual rmr_bypass_pred_if bus;

    // STATE
    pred_model model;
    longint unsigned rng;
    int cycle_count;
    string test_name;
    int errors;
    int checks;
    int test_errors;
    int test_checks;
    int printed;
    int max_printed;
    string summary[$];

    // Stimulus for the coming cycle
    bit next_lookup;
    bit next_lookup_first;
    bit next_lookup_load;
    int next_pc;
    int next_history;
    int next_r1_row;
    bit next_train;
    request_t next_request;

    // Inputs driven in the current cycle, in model form
    bit cur_lookup;
    bit cur_lookup_first;
    bit cur_lookup_load;
    int cur_pc;
    int cur_history;
    bit cur_train;
    request_t cur_request;

    // Outputs sampled in the last cycle
    logic seen_valid;
    logic seen_confident;
    pred_info_t seen_info;
    logic [RowBits-1:0] seen_row;
    int seen_r1_row;
    logic [CountBits-1:0] seen_dropped;
    bit seen_model_valid;
    info_t seen_model;

    // Commit sequence row of the directed tests, never wrapped
    int seq_row;

    // RANDOM NUMBERS
    function int draw(int bound);
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 7);
      rng = rng ^ (rng << 17);
      return (bound <= 0) ? 0 : int'(rng % longint'(bound));
    endfunction

    function bit chance(int percent);
      return draw(100) < percent;
    endfunction

    // REPORTING
    function void fail(string text);
      errors++;
      test_errors++;
      printed++;
      if (printed <= max_printed) begin
        $display("ERROR %s cycle %0d: %s", test_name, cycle_count, text);
      end else if (printed == max_printed + 1) begin
        $display("ERROR further errors not printed");
      end
    endfunction

    function string inputs_text();
      string text;
      text = $sformatf("r1_row %0d", seen_r1_row);
      if (cur_lookup) begin
        text = {
          text,
          $sformatf(
              " lookup first %0d load %0d pc %h hist %h",
              cur_lookup_first,
              cur_lookup_load,
              cur_pc,
              cur_history
          )
        };
      end
      if (cur_train) text = {text, " train ", request_text(cur_request)};
      return text;
    endfunction

    // CYCLE
    function request_t noise_request();
      request_t request;
      request.load_valid = chance(50);
      request.load_fp = chance(50);
      request.load_row = draw(SeqRows);
      request.load_slot = draw(W);
      request.load_pc = draw(1 << PcBits);
      request.load_addr = draw(1 << AddrBits);
      request.history = draw(1 << HistBits);
      request.info.lookup = chance(50);
      request.info.provider = draw(Tables);
      request.info.conf = draw(MaxConf + 1);
      request.info.row = draw(R);
      request.info.slot = draw(W);
      request.info.mismatch = chance(50);
      request.store_valid = chance(50);
      request.store_wide = chance(50);
      request.store_fp = chance(50);
      request.store_row = draw(SeqRows);
      request.store_slot = draw(W);
      request.store_addr = draw(1 << AddrBits);
      request.store_younger = chance(50);
      request.store_dropped = chance(50);
      request.dropped_row = draw(SeqRows);
      request.dropped_slot = draw(W);
      request.older_dropped = chance(50);
      request.older_slot = draw(W);
      return request;
    endfunction

    // Fields that no valid qualifies are random, to show that they are ignored.
    function void set_idle();
      next_lookup = 1'b0;
      next_lookup_first = 1'b0;
      next_lookup_load = chance(50);
      next_pc = draw(1 << PcBits);
      next_history = draw(1 << HistBits);
      next_r1_row = draw(R);
      next_train = 1'b0;
      next_request = noise_request();
    endfunction

    function void drive(bit in_reset);
      cur_lookup = in_reset ? 1'b0 : next_lookup;
      cur_lookup_first = cur_lookup ? next_lookup_first : chance(50);
      cur_lookup_load = next_lookup_load;
      cur_pc = next_pc;
      cur_history = next_history;
      cur_train = in_reset ? 1'b0 : next_train;
      cur_request = next_request;
      bus.lookup = cur_lookup;
      bus.lookup_first = cur_lookup_first;
      bus.lookup_load = cur_lookup_load;
      bus.lookup_pc = cur_pc[PcBits-1:0];
      bus.lookup_history = cur_history[HistBits-1:0];
      bus.r1_row = next_r1_row[RowBits-1:0];
      seen_r1_row = next_r1_row;
      bus.train_valid = cur_train;
      bus.train_req = request_to_port(cur_request);
    endfunction

    function void check_outputs();
      int expect_row;
      int expect_drops;
      seen_valid = bus.pred_valid;
      seen_confident = bus.pred_confident;
      seen_info = bus.pred_info;
      seen_row = bus.pred_row;
      seen_dropped = bus.train_dropped;
      seen_model_valid = model.held_valid;
      seen_model = model.held;
      checks++;
      test_checks++;

      if (!bus.rst_n) begin
        if (bus.pred_valid !== 1'b0) fail($sformatf("pred_valid_o %b in reset", bus.pred_valid));
        if (bus.pred_confident !== 1'b0)
          fail($sformatf("pred_confident_o %b in reset", bus.pred_confident));
        if (bus.train_dropped !== '0)
          fail($sformatf("train_dropped_o %0d in reset", bus.train_dropped));
        return;
      end

      if (bus.pred_valid !== model.held_valid) begin
        fail($sformatf("pred_valid_o expected %0d seen %b", model.held_valid, bus.pred_valid));
      end
      if (bus.pred_confident !== (model.held_valid && model.held.conf >= 2)) begin
        fail($sformatf(
             "pred_confident_o expected %0d seen %b (%s)",
             model.held_valid && model.held.conf >= 2,
             bus.pred_confident,
             info_text(
                 model.held
             )
             ));
      end
      if (bus.pred_info.lookup !== model.held_valid) begin
        fail($sformatf(
             "pred_info_o.lookup expected %0d seen %b", model.held_valid, bus.pred_info.lookup));
      end
      if (bus.pred_info.mismatch !== 1'b0) begin
        fail($sformatf("pred_info_o.mismatch seen %b", bus.pred_info.mismatch));
      end
      if (model.held_valid) begin
        if (bus.pred_info.provider !== rmr_provider_e'(model.held.provider[1:0])
            || bus.pred_info.conf !== model.held.conf[1:0]
            || bus.pred_info.dist_row !== model.held.row[DistBits-1:0]
            || bus.pred_info.dist_slot !== model.held.slot[SlotBits-1:0]) begin
          fail($sformatf(
               "pred_info_o expected provider %0d conf %0d dist (%0d,%0d) seen %0d %0d (%0d,%0d)",
               model.held.provider,
               model.held.conf,
               model.held.row,
               model.held.slot,
               bus.pred_info.provider,
               bus.pred_info.conf,
               bus.pred_info.dist_row,
               bus.pred_info.dist_slot
               ));
        end
        expect_row = (seen_r1_row - model.held.row + R) % R;
        if (bus.pred_row !== expect_row[RowBits-1:0]) begin
          fail($sformatf(
               "pred_row_o expected %0d seen %0d (r1_row %0d dist row %0d)",
               expect_row,
               bus.pred_row,
               seen_r1_row,
               model.held.row
               ));
        end
      end

      expect_drops =
          model.drops(cur_lookup, cur_lookup_first, cur_lookup_load, cur_train, cur_request);
      if (bus.train_dropped !== expect_drops[CountBits-1:0]) begin
        fail($sformatf(
             "train_dropped_o expected %0d seen %0d (%s)",
             expect_drops,
             bus.train_dropped,
             inputs_text()
             ));
      end
    endfunction

    // One cycle from one time unit after a rising edge: drive, check before the next edge, and
    // step the model at that edge.
    task cycle();
      drive(!bus.rst_n);
      #6;
      check_outputs();
      @(posedge bus.clk);
      cycle_count++;
      if (!bus.rst_n) begin
        model.reset();
      end else begin
        model.step(cur_lookup, cur_lookup_first, cur_lookup_load, cur_pc, cur_history, cur_train,
                   cur_request);
      end
      #1;
      set_idle();
    endtask

    task idle(int cycles);
      repeat (cycles) cycle();
    endtask

    // Reset is raised and dropped two time units after a rising edge, with every valid low.
    task apply_reset(int hold);
      set_idle();
      drive(1'b1);
      #1 bus.rst_n = 1'b0;
      #5;
      check_outputs();
      @(posedge bus.clk);
      cycle_count++;
      model.reset();
      #1;
      repeat (hold) begin
        set_idle();
        cycle();
      end
      set_idle();
      drive(1'b1);
      #1 bus.rst_n = 1'b1;
      #5;
      check_outputs();
      @(posedge bus.clk);
      cycle_count++;
      model.step(1'b0, 1'b0, 1'b0, 0, 0, 1'b0, cur_request);
      #1;
      set_idle();
    endtask

    task begin_test(string name, bit wait_sweep = 1'b1);
      test_name = name;
      test_errors = 0;
      test_checks = 0;
      seq_row = 100;
      apply_reset(2);
      if (wait_sweep) idle(SweepCycles);
    endtask

    function void end_test();
      summary.push_back($sformatf(
                        "TEST %s checks %0d errors %0d", test_name, test_checks, test_errors));
    endfunction

    // DIRECTED TEST STEPS
    function info_t make_info(int provider, int conf, int row, int slot, bit mismatch = 1'b0);
      info_t info;
      info.lookup = 1'b1;
      info.provider = provider;
      info.conf = conf;
      info.row = row;
      info.slot = slot;
      info.mismatch = mismatch;
      return info;
    endfunction

    function info_t no_info();
      info_t info;
      info = '{default: 0};
      return info;
    endfunction

    // What a lookup finds in freshly swept tables
    function info_t swept_info();
      return make_info(0, 0, 0, 0);
    endfunction

    function request_t load_request(int pc, int history, int addr, bit fp, int row, int slot,
                                    info_t info);
      request_t request;
      request = '{default: 0};
      request.load_valid = 1'b1;
      request.load_fp = fp;
      request.load_row = row % SeqRows;
      request.load_slot = slot;
      request.load_pc = pc;
      request.load_addr = addr;
      request.history = history;
      request.info = info;
      return request;
    endfunction

    function request_t store_request(int addr, bit wide, bit fp, int row, int slot);
      request_t request;
      request = '{default: 0};
      request.load_row = row % SeqRows;
      request.store_valid = 1'b1;
      request.store_wide = wide;
      request.store_fp = fp;
      request.store_row = row % SeqRows;
      request.store_slot = slot;
      request.store_addr = addr;
      return request;
    endfunction

    function request_t both_request(request_t load, request_t store);
      request_t request;
      request = load;
      request.store_valid = 1'b1;
      request.store_wide = store.store_wide;
      request.store_fp = store.store_fp;
      request.store_row = store.store_row;
      request.store_slot = store.store_slot;
      request.store_addr = store.store_addr;
      request.store_younger = (store.store_row == load.load_row) ? store.store_slot > load.load_slot
          : ((store.store_row - load.load_row + SeqRows) % SeqRows) < SeqRows / 2;
      return request;
    endfunction

    task train(request_t request);
      next_train   = 1'b1;
      next_request = request;
      cycle();
    endtask

    // Lookup cycle, then the first R1 cycle, whose outputs are left in seen_*.
    task look(int pc, int history);
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = history;
      cycle();
      cycle();
    endtask

    // Checks the outputs sampled in the last cycle against values worked by hand, and the model
    // against the same values.
    function void expect_seen(string what, bit valid, info_t want);
      string got;
      bit wrong;
      got = $sformatf(
          "valid %b confident %b provider %0d conf %0d dist (%0d,%0d)",
          seen_valid,
          seen_confident,
          seen_info.provider,
          seen_info.conf,
          seen_info.dist_row,
          seen_info.dist_slot
      );
      wrong = seen_valid !== valid || seen_info.lookup !== valid || seen_info.mismatch !== 1'b0;
      if (valid) begin
        wrong |= seen_confident !== (want.conf >= 2);
        wrong |= seen_info.provider !== rmr_provider_e'(want.provider[1:0]);
        wrong |= seen_info.conf !== want.conf[1:0];
        wrong |= seen_info.dist_row !== want.row[DistBits-1:0];
        wrong |= seen_info.dist_slot !== want.slot[SlotBits-1:0];
      end
      checks++;
      test_checks++;
      if (wrong) begin
        fail($sformatf(
             "%s: expected valid %0d %s, seen %s", what, valid, valid ? info_text(want) : "", got));
      end
      if (seen_model_valid != valid || (valid && (seen_model.provider != want.provider
          || seen_model.conf != want.conf || seen_model.row != want.row
          || seen_model.slot != want.slot))) begin
        fail($sformatf(
             "%s: reference model disagrees with the hand-worked value (%0d %s)",
             what,
             seen_model_valid,
             info_text(
                 seen_model
             )
             ));
      end
    endfunction

    // A load that looked up swept tables (base, confidence 0, distance 0) trains, so an actual
    // distance other than 0 shows up as a short-table entry of confidence 1.
    task probe(string what, int pc, int history, int addr, bit fp, int row, int slot, bit found,
               int want_row = 0, int want_slot = 0);
      train(load_request(pc, history, addr, fp, row, slot, swept_info()));
      idle(1);
      look(pc, history);
      if (found) expect_seen(what, 1'b1, make_info(1, 1, want_row, want_slot));
      else expect_seen(what, 1'b1, swept_info());
    endtask

    // A store then a load of the same address, which trains the load with the given distance.
    task train_distance(int pc, int history, int addr, bit fp, int row, int slot, info_t info,
                        int load_slot = 5);
      train(store_request(addr, 1'b1, fp, seq_row, slot));
      seq_row += row;
      train(load_request(pc, history, addr, fp, seq_row, load_slot, info));
      seq_row++;
    endtask

    // DIRECTED TESTS
    task test_sweep();
      int pc;
      pc = 'h0031;

      // State before the reset, which the sweep must clear
      begin_test("sweep");
      train_distance(pc, 0, 'h0200, 1'b0, 4, 2, swept_info());
      idle(1);
      train_distance(pc, 0, 'h0200, 1'b0, 4, 2, make_info(1, 1, 4, 2));
      idle(1);
      look(pc, 0);
      expect_seen("trained before reset", 1'b1, make_info(1, 2, 4, 2));
      train(store_request('h0204, 1'b1, 1'b0, seq_row, 3));
      idle(3);

      // Lookup and training in the first cycle after reset
      apply_reset(3);
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      next_train = 1'b1;
      next_request = both_request(
          load_request(
              pc, 0, 'h0200, 1'b0, 500, 4, swept_info()
          ),
          store_request(
              'h0201, 1'b1, 1'b0, 500, 1)
      );
      cycle();
      if (seen_dropped !== 2)
        fail($sformatf("load and store in the first cycle: drops %0d", seen_dropped));
      cycle();
      expect_seen("lookup in the first cycle after reset", 1'b0, no_info());

      // Last sweep cycle (126), then the first cycle after the sweep (127)
      idle(SweepCycles - 3);
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      next_train = 1'b1;
      next_request = store_request('h0204, 1'b1, 1'b0, 600, 1);
      cycle();
      if (seen_dropped !== 1)
        fail($sformatf("store in the last sweep cycle: drops %0d", seen_dropped));
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      next_train = 1'b1;
      next_request = store_request('h0208, 1'b1, 1'b0, 600, 2);
      cycle();
      expect_seen("lookup in the last sweep cycle", 1'b0, no_info());
      if (seen_dropped !== 0) fail("store in the first cycle after the sweep was dropped");
      cycle();
      expect_seen("lookup in the first cycle after the sweep", 1'b1, swept_info());

      // The store of the last sweep cycle left nothing, the one after it did, and nothing
      // written before the reset survives.
      probe("store dropped in the sweep", 'h0032, 0, 'h0204, 1'b0, 603, 0, 1'b0);
      probe("store after the sweep", 'h0033, 0, 'h0208, 1'b0, 603, 0, 1'b1, 3, 2);
      probe("store before the reset", 'h0034, 0, 'h0200, 1'b0, 604, 0, 1'b0);
      end_test();
    endtask

    // A reset during the sweep starts it again, and a prediction held in R1 is lost.
    task test_sweep_restart();
      int pc;
      pc = 'h0035;
      begin_test("restart");
      look(pc, 0);
      expect_seen("held before the reset", 1'b1, swept_info());
      apply_reset(1);
      expect_seen("held prediction lost in reset", 1'b0, no_info());
      idle(SweepCycles / 2);
      apply_reset(2);
      idle(SweepCycles - 20);
      look(pc, 0);
      expect_seen("lookup in the restarted sweep", 1'b0, no_info());
      next_train   = 1'b1;
      next_request = store_request('h0300, 1'b1, 1'b0, 50, 1);
      cycle();
      if (seen_dropped !== 1) begin
        fail($sformatf("store in the restarted sweep: drops %0d", seen_dropped));
      end
      idle(30);
      look(pc, 0);
      expect_seen("lookup after the restarted sweep", 1'b1, swept_info());
      probe("store dropped in the restarted sweep", pc + 1, 0, 'h0300, 1'b0, 52, 0, 1'b0);
      end_test();
    endtask

    task test_provider();
      int pc;
      int other;
      int history;
      int history_far;
      pc = 'h0123;
      other = pc ^ 'h0041;  // same indexes in every table, other tags
      history = 'h5a3c;
      history_far = 'h963c;  // same low byte, so the same short entry
      begin_test("provider");

      look(pc, history);
      expect_seen("base after the sweep", 1'b1, swept_info());

      // Base provider, distance differs at confidence 0: base replaced, short allocated
      train_distance(pc, history, 'h0300, 1'b0, 3, 2, swept_info());
      idle(1);
      look(pc, history);
      expect_seen("short after allocation", 1'b1, make_info(1, 1, 3, 2));
      look(pc, history_far);
      expect_seen("short shared by a longer history", 1'b1, make_info(1, 1, 3, 2));
      look(other, history);
      expect_seen("short tag differs, base provides", 1'b1, make_info(0, 1, 3, 2));

      // Short provider, distance differs at confidence 1: short falls, long allocated
      train_distance(pc, history, 'h0300, 1'b0, 5, 1, make_info(1, 1, 3, 2));
      idle(1);
      look(pc, history);
      expect_seen("long after allocation", 1'b1, make_info(2, 1, 5, 1));
      look(pc, history_far);
      expect_seen("long misses on another history", 1'b1, make_info(1, 0, 3, 2));
      look(other, history);
      expect_seen("long tag differs", 1'b1, make_info(0, 1, 3, 2));
      look(pc ^ 'h0001, history);
      expect_seen("other index", 1'b1, swept_info());

      // Long provider, distance differs: no further allocation
      train_distance(pc, history, 'h0300, 1'b0, 7, 0, make_info(2, 1, 5, 1));
      idle(1);
      look(pc, history);
      expect_seen("long falls", 1'b1, make_info(2, 0, 5, 1));
      train_distance(pc, history, 'h0300, 1'b0, 7, 0, make_info(2, 0, 5, 1));
      idle(1);
      look(pc, history);
      expect_seen("long replaced", 1'b1, make_info(2, 1, 7, 0));
      look(pc, history_far);
      expect_seen("short untouched by a long provider", 1'b1, make_info(1, 0, 3, 2));
      end_test();
    endtask

    task test_confidence();
      int pc;
      pc = 'h0044;
      begin_test("confidence");
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, swept_info());
      idle(1);
      look(pc, 0);
      expect_seen("allocated at 1", 1'b1, make_info(1, 1, 6, 4));

      // Rise to 2, which predicts, and to 3, which saturates
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, make_info(1, 1, 6, 4));
      idle(1);
      look(pc, 0);
      expect_seen("rise to 2", 1'b1, make_info(1, 2, 6, 4));
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, make_info(1, 2, 6, 4));
      idle(1);
      look(pc, 0);
      expect_seen("rise to 3", 1'b1, make_info(1, 3, 6, 4));
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, make_info(1, 3, 6, 4));
      idle(1);
      look(pc, 0);
      expect_seen("saturated at 3", 1'b1, make_info(1, 3, 6, 4));

      // No actual distance (class differs): falls by one
      train(store_request('h0400, 1'b1, 1'b0, seq_row, 4));
      seq_row += 6;
      train(load_request(pc, 0, 'h0400, 1'b1, seq_row, 5, make_info(1, 3, 6, 4)));
      seq_row++;
      idle(1);
      look(pc, 0);
      expect_seen("no distance, fall", 1'b1, make_info(1, 2, 6, 4));

      // Mismatch mark: to 0 whatever the distance says
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, make_info(1, 2, 6, 4, 1'b1));
      idle(1);
      look(pc, 0);
      expect_seen("mismatch", 1'b1, make_info(1, 0, 6, 4));

      // No distance at 0: unchanged
      train(load_request(pc, 0, 'h0480, 1'b1, seq_row, 5, make_info(1, 0, 6, 4)));
      seq_row++;
      idle(1);
      look(pc, 0);
      expect_seen("no distance at 0", 1'b1, make_info(1, 0, 6, 4));

      // Distance differs at 1: falls, keeps its distance, and the long table takes the new one
      train_distance(pc, 0, 'h0400, 1'b1, 6, 4, make_info(1, 0, 6, 4));
      idle(1);
      train_distance(pc, 0, 'h0400, 1'b1, 2, 1, make_info(1, 1, 6, 4));
      idle(1);
      look(pc, 0);
      expect_seen("long takes the new distance", 1'b1, make_info(2, 1, 2, 1));

      // Load without lookup fields writes no predictor table
      train_distance(pc, 0, 'h0400, 1'b1, 2, 1, no_info());
      idle(1);
      look(pc, 0);
      expect_seen("no lookup fields", 1'b1, make_info(2, 1, 2, 1));
      end_test();
    endtask

    // Lookup in the second cycle of a training request
    task look_during(string what, int pc, int history, request_t request, bit made, info_t want);
      train(request);
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = history;
      cycle();
      cycle();
      if (made) expect_seen(what, 1'b1, want);
      else expect_seen(what, 1'b0, no_info());
    endtask

    task test_abandon();
      int pc;
      request_t request;
      pc = 'h0052;
      begin_test("abandon");

      // Allocation writes: abandoned, and the next lookup sees the new entry
      train(store_request('h0500, 1'b1, 1'b0, seq_row, 1));
      seq_row += 2;
      look_during("lookup beside an allocation", pc, 0, load_request(
                  pc, 0, 'h0500, 1'b0, seq_row, 3, swept_info()), 1'b0, swept_info());
      look(pc, 0);
      expect_seen("after the allocation", 1'b1, make_info(1, 1, 2, 1));

      // Store only, and a load without lookup fields: no predictor write
      seq_row++;
      look_during("lookup beside a store", pc, 0, store_request('h0500, 1'b1, 1'b0, seq_row, 1),
                  1'b1, make_info(1, 1, 2, 1));
      request = load_request(pc, 0, 'h0500, 1'b0, seq_row + 2, 3, no_info());
      look_during("lookup beside a load without lookup fields", pc, 0, request, 1'b1, make_info(
                  1, 1, 2, 1));

      // Training that changes nothing writes nothing
      seq_row += 5;
      request = load_request(pc, 0, 'h0580, 1'b0, seq_row, 3, make_info(1, 0, 2, 1));
      look_during("lookup beside an unchanged entry", pc, 0, request, 1'b1, make_info(1, 1, 2, 1));

      // The lookup of the first training cycle reads the old entry
      train(store_request('h0500, 1'b1, 1'b0, seq_row, 1));
      seq_row += 2;
      next_train = 1'b1;
      next_request = load_request(pc, 0, 'h0500, 1'b0, seq_row, 3, make_info(1, 1, 2, 1));
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      cycle();
      cycle();
      expect_seen("lookup in the first training cycle", 1'b1, make_info(1, 1, 2, 1));
      look(pc, 0);
      expect_seen("after the rise", 1'b1, make_info(1, 2, 2, 1));

      // No eligible load
      next_lookup = 1'b1;
      next_lookup_load = 1'b0;
      next_pc = pc;
      next_history = 0;
      cycle();
      cycle();
      expect_seen("group without an eligible load", 1'b0, no_info());

      // Back-to-back lookups
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      cycle();
      next_lookup = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc ^ 'h0001;
      next_history = 0;
      cycle();
      expect_seen("first of two lookups", 1'b1, make_info(1, 2, 2, 1));
      cycle();
      expect_seen("second of two lookups", 1'b1, swept_info());
      end_test();
    endtask

    task test_hold();
      int pc;
      pc = 'h0066;
      begin_test("hold");
      train_distance(pc, 0, 'h0600, 1'b0, 9, 2, swept_info());
      idle(1);
      train_distance(pc, 0, 'h0600, 1'b0, 9, 2, make_info(1, 1, 9, 2));
      idle(1);
      look(pc, 0);
      expect_seen("confident", 1'b1, make_info(1, 2, 9, 2));

      // R1 holds while training rewrites the same entry and others
      train_distance(pc, 0, 'h0600, 1'b0, 9, 2, make_info(1, 2, 9, 2, 1'b1));
      expect_seen("held over a write", 1'b1, make_info(1, 2, 9, 2));
      train_distance(pc, 0, 'h0600, 1'b0, 4, 0, make_info(1, 0, 9, 2));
      expect_seen("held over an allocation", 1'b1, make_info(1, 2, 9, 2));
      for (int k = 0; k < 2 * R; k++) begin
        next_r1_row = k % R;
        cycle();
      end
      expect_seen("held", 1'b1, make_info(1, 2, 9, 2));
      look(pc, 0);
      expect_seen("new lookup", 1'b1, make_info(2, 1, 4, 0));
      end_test();
    endtask

    task test_bank();
      int pc;
      request_t load;
      begin_test("bank");
      pc = 'h0070;

      // Different banks: both written
      train(store_request('h0010, 1'b1, 1'b0, 200, 1));
      load = load_request(pc, 0, 'h0010, 1'b0, 203, 2, no_info());
      train(both_request(load, store_request('h0011, 1'b1, 1'b0, 203, 4)));
      if (seen_dropped !== 0) fail("different banks counted a drop");
      probe("different banks, load written", pc + 1, 0, 'h0010, 1'b0, 205, 0, 1'b1, 2, 2);
      probe("different banks, store written", pc + 2, 0, 'h0011, 1'b0, 206, 0, 1'b1, 3, 4);

      // Same bank, other entry, store younger: the load's write is lost
      train(store_request('h0020, 1'b1, 1'b0, 300, 1));
      load = load_request(pc, 0, 'h0020, 1'b0, 303, 2, no_info());
      train(both_request(load, store_request('h0022, 1'b1, 1'b0, 303, 4)));
      if (seen_dropped !== 1) fail($sformatf("same bank: drops %0d, expected 1", seen_dropped));
      probe("same bank, older load dropped", pc + 3, 0, 'h0020, 1'b0, 305, 0, 1'b1, 5, 1);
      probe("same bank, younger store written", pc + 4, 0, 'h0022, 1'b0, 306, 0, 1'b1, 3, 4);

      // Same bank, other entry, store older: the load's write is still the one lost
      train(store_request('h0032, 1'b1, 1'b0, 400, 0));
      train(load_request(pc, 0, 'h0030, 1'b0, 401, 1, no_info()));
      load = load_request(pc, 0, 'h0030, 1'b0, 403, 4, no_info());
      train(both_request(load, store_request('h0032, 1'b1, 1'b0, 403, 2)));
      if (seen_dropped !== 1) fail($sformatf("same bank: drops %0d, expected 1", seen_dropped));
      probe("same bank, older store written", pc + 5, 0, 'h0032, 1'b0, 405, 0, 1'b1, 2, 2);
      probe("same bank, younger load dropped", pc + 6, 0, 'h0030, 1'b0, 406, 0, 1'b1, 5, 1);

      // Same entry: the younger wins and nothing is counted
      load = load_request(pc, 0, 'h0040, 1'b0, 503, 2, no_info());
      train(both_request(load, store_request('h0040, 1'b1, 1'b0, 503, 4)));
      if (seen_dropped !== 0) fail("same entry counted a drop");
      probe("same entry, younger store wins", pc + 7, 0, 'h0040, 1'b0, 505, 0, 1'b1, 2, 4);
      load = load_request(pc, 0, 'h0050, 1'b0, 603, 4, no_info());
      train(both_request(load, store_request('h0050, 1'b1, 1'b0, 603, 2)));
      probe("same entry, younger load wins", pc + 8, 0, 'h0050, 1'b0, 605, 0, 1'b1, 2, 4);

      // Addresses that fold to one index share an entry
      train(store_request('h0460, 1'b1, 1'b0, 700, 3));
      probe("folded address", pc + 9, 0, 'h0061, 1'b0, 702, 0, 1'b1, 2, 3);
      end_test();
    endtask

    task test_forward();
      int pc;
      request_t load;
      begin_test("forward");
      pc = 'h0081;

      // Read before write: a younger store of the same entry is not the producer
      train(store_request('h0100, 1'b1, 1'b0, 200, 3));
      load = both_request(
          load_request(
              pc, 0, 'h0100, 1'b0, 204, 2, swept_info()
          ),
          store_request(
              'h0100, 1'b1, 1'b0, 204, 5)
      );
      train(load);
      idle(1);
      look(pc, 0);
      expect_seen("younger store not forwarded", 1'b1, make_info(1, 1, 4, 3));

      // Older store of the same request and entry
      load = both_request(
          load_request(
              pc + 1, 0, 'h0110, 1'b0, 300, 4, swept_info()
          ),
          store_request(
              'h0110, 1'b1, 1'b0, 300, 1)
      );
      train(load);
      idle(1);
      look(pc + 1, 0);
      expect_seen("older store forwarded", 1'b1, make_info(1, 1, 0, 1));

      // Older narrower store of the same entry: no producer
      train(store_request('h0120, 1'b1, 1'b0, 390, 3));
      load = both_request(
          load_request(
              pc + 2, 0, 'h0120, 1'b0, 400, 4, swept_info()
          ),
          store_request(
              'h0120, 1'b0, 1'b0, 400, 1)
      );
      train(load);
      idle(1);
      look(pc + 2, 0);
      expect_seen("older narrower store forwarded", 1'b1, swept_info());

      // Older fsd to an ld: class differs
      load = both_request(
          load_request(
              pc + 3, 0, 'h0130, 1'b0, 500, 4, swept_info()
          ),
          store_request(
              'h0130, 1'b1, 1'b1, 500, 1)
      );
      train(load);
      idle(1);
      look(pc + 3, 0);
      expect_seen("older store of the other class", 1'b1, swept_info());

      // Older store on another entry: the load reads its own entry
      train(store_request('h0141, 1'b1, 1'b0, 590, 5));
      load = both_request(
          load_request(
              pc + 4, 0, 'h0141, 1'b0, 600, 4, swept_info()
          ),
          store_request(
              'h0142, 1'b1, 1'b0, 600, 1)
      );
      train(load);
      idle(1);
      look(pc + 4, 0);
      expect_seen("older store elsewhere", 1'b1, make_info(1, 1, 10, 5));
      end_test();
    endtask

    task test_producers();
      int pc;
      begin_test("producers");
      pc = 'h0091;

      // Narrower store invalidates
      train(store_request('h0700, 1'b1, 1'b0, 200, 1));
      train(store_request('h0700, 1'b0, 1'b0, 201, 2));
      probe("narrower store invalidates", pc, 0, 'h0700, 1'b0, 203, 0, 1'b0);
      train(store_request('h0710, 1'b1, 1'b0, 210, 1));
      train(store_request('h0712, 1'b0, 1'b0, 211, 2));
      probe("narrower store elsewhere", pc + 1, 0, 'h0710, 1'b0, 213, 0, 1'b1, 3, 1);

      // Classes
      train(store_request('h0720, 1'b1, 1'b1, 220, 1));
      probe("fsd to fld", pc + 2, 0, 'h0720, 1'b1, 222, 0, 1'b1, 2, 1);
      train(store_request('h0730, 1'b1, 1'b1, 230, 1));
      probe("fsd to ld", pc + 3, 0, 'h0730, 1'b0, 232, 0, 1'b0);
      train(store_request('h0740, 1'b1, 1'b0, 240, 1));
      probe("sd to fld", pc + 4, 0, 'h0740, 1'b1, 242, 0, 1'b0);

      // A load is a producer too
      train(load_request(pc + 5, 0, 'h0750, 1'b1, 250, 3, no_info()));
      probe("fld to fld", pc + 6, 0, 'h0750, 1'b1, 254, 1, 1'b1, 4, 3);

      // Row difference of 41 is trained, 42 or more is not
      train(store_request('h0760, 1'b1, 1'b0, 300, 2));
      probe("41 rows", pc + 7, 0, 'h0760, 1'b0, 341, 0, 1'b1, 41, 2);
      train(store_request('h0770, 1'b1, 1'b0, 400, 2));
      probe("42 rows", pc + 8, 0, 'h0770, 1'b0, 442, 0, 1'b0);
      train(store_request('h0780, 1'b1, 1'b0, 450, 2));
      probe("500 rows", pc + 9, 0, 'h0780, 1'b0, 950, 0, 1'b0);

      // Same row: only an older slot
      train(store_request('h0790, 1'b1, 1'b0, 500, 2));
      probe("same row, older slot", pc + 10, 0, 'h0790, 1'b0, 500, 3, 1'b1, 0, 2);
      train(store_request('h07a0, 1'b1, 1'b0, 510, 3));
      probe("same row, same slot", pc + 11, 0, 'h07a0, 1'b0, 510, 3, 1'b0);
      train(store_request('h07b0, 1'b1, 1'b0, 520, 4));
      probe("same row, younger slot", pc + 12, 0, 'h07b0, 1'b0, 520, 3, 1'b0);

      // Sequence rows wrap at 2^10
      train(store_request('h07c0, 1'b1, 1'b0, SeqRows - 4, 3));
      probe("across the wrap", pc + 13, 0, 'h07c0, 1'b0, SeqRows + 5, 0, 1'b1, 9, 3);
      train(store_request('h07d0, 1'b1, 1'b0, 5, 3));
      probe("behind the wrap", pc + 14, 0, 'h07d0, 1'b0, SeqRows - 3, 0, 1'b0);
      end_test();
    endtask

    task test_row();
      int pc;
      begin_test("row");
      pc = 'h00a2;
      train_distance(pc, 0, 'h0800, 1'b0, 17, 5, swept_info(), 0);
      idle(1);
      look(pc, 0);
      expect_seen("distance 17", 1'b1, make_info(1, 1, 17, 5));
      for (int k = 0; k < R; k++) begin
        next_r1_row = k;
        cycle();
        if (int'(seen_row) != (k - 17 + R) % R)
          fail($sformatf("row %0d gave candidate %0d", k, seen_row));
      end
      train_distance(pc, 0, 'h0800, 1'b0, 41, 0, make_info(1, 1, 17, 5), 0);
      idle(1);
      train_distance(pc, 0, 'h0800, 1'b0, 41, 0, make_info(2, 1, 41, 0), 0);
      idle(1);
      look(pc, 0);
      expect_seen("distance 41", 1'b1, make_info(2, 2, 41, 0));
      for (int k = 0; k < R; k++) begin
        next_r1_row = k;
        cycle();
        if (int'(seen_row) != (k + 1) % R)
          fail($sformatf("row %0d gave candidate %0d", k, seen_row));
      end
      end_test();
    endtask

    // Commit also dropped an older store of the load's row
    function request_t with_dropped(request_t request, int row, int slot);
      request.store_dropped = 1'b1;
      request.dropped_row   = row % SeqRows;
      request.dropped_slot  = slot;
      request.older_dropped = request.load_valid && slot < request.load_slot;
      request.older_slot    = slot;
      return request;
    endfunction

    // A second dropped store, older than the load
    function request_t with_older(request_t request, int slot);
      request.older_dropped = 1'b1;
      request.older_slot    = slot;
      return request;
    endfunction

    // A store of another bank, so that its write never meets the load's
    function request_t store_beside(request_t load, int row, int slot);
      return both_request(load, store_request(load.load_addr ^ 1, 1'b1, 1'b0, row, slot));
    endfunction

    task test_barrier();
      int pc;
      request_t request;
      pc = 'h00b1;
      begin_test("barrier");

      // No barrier after reset
      train(store_request('h0200, 1'b1, 1'b0, 200, 1));
      probe("no barrier after reset", pc, 0, 'h0200, 1'b0, 203, 0, 1'b1, 3, 1);

      // Own dropped store older than the load, a row after the entry
      train(store_request('h0210, 1'b1, 1'b0, 300, 1));
      request = load_request(pc + 1, 0, 'h0210, 1'b0, 305, 4, swept_info());
      request = with_dropped(store_beside(request, 305, 5), 305, 2);
      train(request);
      if (seen_dropped !== 0) fail($sformatf("dropped store counted %0d", seen_dropped));
      idle(1);
      look(pc + 1, 0);
      expect_seen("own barrier blocks an older row", 1'b1, swept_info());

      // Own dropped store in the row of the entry: slots decide
      train(store_request('h0220, 1'b1, 1'b0, 312, 1));
      request = load_request(pc + 2, 0, 'h0220, 1'b0, 312, 5, swept_info());
      request = with_dropped(store_beside(request, 312, 4), 312, 3);
      train(request);
      idle(1);
      look(pc + 2, 0);
      expect_seen("own barrier blocks an older slot of its row", 1'b1, swept_info());
      // The entry is written out of commit order, to lie after the dropped store.
      train(store_request('h0230, 1'b1, 1'b0, 322, 3));
      request = load_request(pc + 3, 0, 'h0230, 1'b0, 322, 5, swept_info());
      request = with_dropped(store_beside(request, 322, 4), 322, 2);
      train(request);
      idle(1);
      look(pc + 3, 0);
      expect_seen("own barrier passes a younger slot of its row", 1'b1, make_info(1, 1, 0, 3));

      // Register barrier from a store-only request, same row as the later load
      train(store_request('h0240, 1'b1, 1'b0, 420, 1));
      train(with_dropped(store_request('h0250, 1'b1, 1'b0, 420, 3), 420, 2));
      probe("register blocks an older slot", pc + 4, 0, 'h0240, 1'b0, 420, 5, 1'b0);
      train(store_request('h0290, 1'b1, 1'b0, 428, 5));
      train(with_dropped(store_request('h0261, 1'b1, 1'b0, 430, 3), 430, 2));
      train(store_request('h0270, 1'b1, 1'b0, 430, 4));
      probe("register passes a younger slot", pc + 5, 0, 'h0270, 1'b0, 430, 5, 1'b1, 0, 4);
      train(store_request('h0280, 1'b1, 1'b0, 431, 1));
      probe("register passes a younger row", pc + 6, 0, 'h0280, 1'b0, 434, 0, 1'b1, 3, 1);
      probe("register blocks an older row", pc + 7, 0, 'h0290, 1'b0, 433, 0, 1'b0);

      // Own dropped store younger than the load: the register, as it was before this request,
      // is the barrier, and the request then moves the register.
      train(store_request('h02a0, 1'b1, 1'b0, 498, 1));
      train(store_request('h02b0, 1'b1, 1'b0, 499, 3));
      request = load_request(pc + 8, 0, 'h02a0, 1'b0, 500, 2, swept_info());
      request = with_dropped(store_beside(request, 500, 5), 500, 4);
      train(request);
      idle(1);
      look(pc + 8, 0);
      expect_seen("younger own dropped store is no barrier", 1'b1, make_info(1, 1, 2, 1));
      probe("register moved by a younger dropped store", pc + 9, 0, 'h02b0, 1'b0, 502, 0, 1'b0);
      train(store_request('h02c0, 1'b1, 1'b0, 501, 1));
      probe("entry younger than the moved register", pc + 10, 0, 'h02c0, 1'b0, 502, 0, 1'b1, 1, 1);

      // sd, ld, sd, sd in one row: the older dropped sd bars the load although the younger one
      // moves the register. The register is retired by then, so it bars nothing.
      train(store_request('h0330, 1'b1, 1'b0, 560, 1));
      request = load_request(pc + 15, 0, 'h0330, 1'b0, 562, 1, swept_info());
      request = with_older(with_dropped(store_beside(request, 562, 3), 562, 2), 0);
      train(request);
      idle(1);
      look(pc + 15, 0);
      expect_seen("older of two dropped stores bars the load", 1'b1, swept_info());
      probe("register moved by the younger of the two", pc + 16, 0, 'h0330, 1'b0, 563, 0, 1'b0);

      // The same-request forward ignores the barrier. The register is set out of commit order
      // to lie between the store and the load.
      train(with_dropped(store_request('h02d1, 1'b1, 1'b0, 650, 5), 650, 4));
      request = both_request(
          load_request(
              pc + 11, 0, 'h02e0, 1'b0, 650, 5, swept_info()
          ),
          store_request(
              'h02e0, 1'b1, 1'b0, 650, 3)
      );
      train(request);
      idle(1);
      look(pc + 11, 0);
      expect_seen("forward ignores the barrier", 1'b1, make_info(1, 1, 0, 3));

      // A store 59 rows on retires the register.
      train(with_dropped(store_request('h02f1, 1'b1, 1'b0, 1000, 3), 1000, 2));
      train(store_request('h0320, 1'b1, 1'b0, 1059, 1));
      probe("barrier 60 rows old", pc + 14, 0, 'h0320, 1'b0, 1060, 0, 1'b1, 1, 1);
      end_test();
    endtask

    // One request a cycle in commit order, each a load with lookup fields at one of four
    // addresses of bank 1, so that the age sweep has to take the read ports.
    task busy(int first_row, int rows);
      for (int k = 0; k < rows; k++) begin
        train(load_request('h0fe0, 0, 'h0e00 + 4 * (k % 4), 1'b0, first_row + k, 2, swept_info()));
      end
    endtask

    function void expect_reached(string what, string name, int earlier);
      checks++;
      test_checks++;
      if (model.count(name) == earlier) fail($sformatf("%s: %s not reached", what, name));
    endfunction

    // Rows advance at most one a cycle, so a full lap of sequence rows takes at least 1,024
    // cycles. Every probe is preceded by an idle cycle, in which the age sweep reads, so that
    // the probe's own read is never taken.
    task test_wrap();
      int pc;
      int earlier;
      pc = 'h00e1;
      begin_test("wrap");

      // Quiet: cleared in the second lap of the age sweep without a request
      earlier = model.count("age_clear_quiet");
      train(store_request('h0900, 1'b1, 1'b0, 200, 1));
      idle(1100);
      expect_reached("quiet lap", "age_clear_quiet", earlier);
      probe("entry a lap old after a quiet gap", pc, 0, 'h0900, 1'b0, 200 + SeqRows + 3, 0, 1'b0);
      train(store_request('h0910, 1'b1, 1'b0, 1300, 2));
      idle(100);
      probe("entry kept over 100 quiet cycles", pc + 1, 0, 'h0910, 1'b0, 1305, 0, 1'b1, 5, 2);

      // Busy: forced age reads, and the entry cleared by its row age
      earlier = model.count("age_read_forced");
      train(store_request('h0920, 1'b1, 1'b0, 1400, 1));
      busy(1401, 1020);
      expect_reached("busy lap", "age_read_forced", earlier);
      idle(1);
      probe("entry a lap old after busy rows", pc + 2, 0, 'h0920, 1'b0, 1400 + SeqRows + 3, 0,
            1'b0);

      // R - 1 rows of traffic keep an entry
      train(store_request('h0930, 1'b1, 1'b0, 2500, 3));
      busy(2501, R - 2);
      idle(1);
      probe("entry R - 1 rows old after busy rows", pc + 3, 0, 'h0930, 1'b0, 2500 + R - 1, 0, 1'b1,
            R - 1, 3);
      end_test();
    endtask

    // The barrier register is retired by a request R rows past it, or after two laps of the age
    // sweep without a request.
    task test_barrier_age();
      int pc;
      int earlier;
      pc = 'h00f2;
      begin_test("barrier_age");

      // R - 1 rows keep it and R rows retire it. The probes go back out of commit order to the
      // barrier's row.
      train(store_request('h0a00, 1'b1, 1'b0, 500, 1));
      train(with_dropped(store_request('h0a11, 1'b1, 1'b0, 500, 4), 500, 3));
      train(store_request('h0a21, 1'b1, 1'b0, 500 + R - 1, 0));
      probe("barrier R - 1 rows old blocks", pc, 0, 'h0a00, 1'b0, 500, 4, 1'b0);
      train(store_request('h0a30, 1'b1, 1'b0, 600, 1));
      train(with_dropped(store_request('h0a41, 1'b1, 1'b0, 600, 4), 600, 3));
      train(store_request('h0a51, 1'b1, 1'b0, 600 + R, 0));
      probe("barrier R rows old retired", pc + 1, 0, 'h0a30, 1'b0, 600, 4, 1'b1, 0, 1);

      // A lap of busy rows: a store in the barrier's row, older than it, trains
      earlier = model.count("barrier_retired");
      train(with_dropped(store_request('h0a61, 1'b1, 1'b0, 700, 4), 700, 3));
      busy(701, 1020);
      expect_reached("busy lap", "barrier_retired", earlier);
      train(store_request('h0a70, 1'b1, 1'b0, 700 + SeqRows, 1));
      idle(1);
      probe("barrier a lap old after busy rows", pc + 2, 0, 'h0a70, 1'b0, 701 + SeqRows, 0, 1'b1, 1,
            1);

      // A lap of quiet cycles
      earlier = model.count("barrier_retired_quiet");
      train(with_dropped(store_request('h0a81, 1'b1, 1'b0, 1800, 4), 1800, 3));
      idle(1100);
      expect_reached("quiet lap", "barrier_retired_quiet", earlier);
      train(store_request('h0a90, 1'b1, 1'b0, 1800 + SeqRows, 1));
      idle(1);
      probe("barrier a lap old after quiet cycles", pc + 3, 0, 'h0a90, 1'b0, 1801 + SeqRows, 0,
            1'b1, 1, 1);
      end_test();
    endtask

    // Dropped stores outside the sweep only move the barrier, and reset clears it.
    task test_barrier_reset();
      int pc;
      pc = 'h00c3;
      begin_test("barrier_reset");
      train(with_dropped(store_request('h0401, 1'b1, 1'b0, 100, 5), 100, 4));
      apply_reset(2);
      idle(5);
      next_train   = 1'b1;
      next_request = with_dropped(store_request('h0411, 1'b1, 1'b0, 100, 5), 100, 4);
      cycle();
      if (seen_dropped !== 1)
        fail($sformatf("dropped store in the sweep: drops %0d", seen_dropped));
      idle(SweepCycles - 6);
      train(store_request('h0420, 1'b1, 1'b0, 98, 1));
      probe("no barrier from the sweep or before the reset", pc, 0, 'h0420, 1'b0, 101, 0, 1'b1, 3,
            1);
      end_test();
    endtask

    // Lookup with lookup_first_i in the cycle after a training request
    task look_first_during(string what, int pc, request_t request, bit load, int drops, bit made,
                           info_t want);
      train(request);
      next_lookup = 1'b1;
      next_lookup_first = 1'b1;
      next_lookup_load = load;
      next_pc = pc;
      next_history = 0;
      cycle();
      if (int'(seen_dropped) != drops) begin
        fail($sformatf("%s: drops expected %0d seen %0d", what, drops, seen_dropped));
      end
      cycle();
      if (made) expect_seen(what, 1'b1, want);
      else expect_seen(what, 1'b0, no_info());
    endtask

    task test_first();
      int pc;
      request_t request;
      pc = 'h00d4;
      begin_test("first", 1'b0);

      // In the sweep: no lookup and no drop
      idle(10);
      next_lookup = 1'b1;
      next_lookup_first = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      cycle();
      if (seen_dropped !== 0) fail($sformatf("first lookup in the sweep: drops %0d", seen_dropped));
      cycle();
      expect_seen("first lookup in the sweep", 1'b0, no_info());
      idle(SweepCycles);

      // Replacement and allocation due: the lookup is made on the old entries, and both writes
      // are lost for one count.
      train(store_request('h0500, 1'b1, 1'b0, 100, 1));
      request = load_request(pc, 0, 'h0500, 1'b0, 102, 3, swept_info());
      look_first_during("first lookup over two writes", pc, request, 1'b1, 1, 1'b1, swept_info());
      look(pc, 0);
      expect_seen("writes lost to a first lookup", 1'b1, swept_info());

      // The distance table kept its entries, so the next load trains
      request = load_request(pc, 0, 'h0500, 1'b0, 103, 3, swept_info());
      look_first_during("first lookup without a load", pc, request, 1'b0, 0, 1'b0, no_info());
      look(pc, 0);
      expect_seen("writes kept without a load", 1'b1, make_info(1, 1, 1, 3));

      // Nothing due
      look_first_during("first lookup beside a store", pc, store_request('h0500, 1'b1, 1'b0, 104, 3
                        ), 1'b1, 0, 1'b1, make_info(1, 1, 1, 3));

      // A training write of the provider only, lost with the lookup seeing the old confidence
      request = load_request(pc, 0, 'h0500, 1'b0, 105, 4, make_info(1, 1, 1, 3));
      look_first_during("first lookup over a rise", pc, request, 1'b1, 1, 1'b1, make_info(1, 1, 1, 3
                        ));
      look(pc, 0);
      expect_seen("rise lost", 1'b1, make_info(1, 1, 1, 3));

      // First lookup in the first training cycle: the writes come a cycle later and land
      train(store_request('h0500, 1'b1, 1'b0, 106, 3));
      next_train = 1'b1;
      next_request = load_request(pc, 0, 'h0500, 1'b0, 107, 4, make_info(1, 1, 1, 3));
      next_lookup = 1'b1;
      next_lookup_first = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      cycle();
      if (seen_dropped !== 0)
        fail($sformatf("first lookup in a first cycle: drops %0d", seen_dropped));
      cycle();
      expect_seen("first lookup in a first training cycle", 1'b1, make_info(1, 1, 1, 3));
      look(pc, 0);
      expect_seen("rise after a first lookup", 1'b1, make_info(1, 2, 1, 3));

      // The count of a first lookup adds to a bank conflict of the same cycle
      train(store_request('h0500, 1'b1, 1'b0, 110, 3));
      train(load_request(pc, 0, 'h0500, 1'b0, 111, 4, make_info(1, 2, 1, 3)));
      request = load_request(pc + 1, 0, 'h0520, 1'b0, 112, 1, no_info());
      next_train = 1'b1;
      next_request = both_request(request, store_request('h0522, 1'b1, 1'b0, 112, 4));
      next_lookup = 1'b1;
      next_lookup_first = 1'b1;
      next_lookup_load = 1'b1;
      next_pc = pc;
      next_history = 0;
      cycle();
      if (seen_dropped !== 2) begin
        fail($sformatf("first lookup beside a bank conflict: drops %0d, expected 2", seen_dropped));
      end
      cycle();
      expect_seen("first lookup beside a bank conflict", 1'b1, make_info(1, 2, 1, 3));
      look(pc, 0);
      expect_seen("rise lost beside a bank conflict", 1'b1, make_info(1, 2, 1, 3));

      // Without lookup_first_i the same lookup is abandoned and the writes land
      train(store_request('h0500, 1'b1, 1'b0, 120, 3));
      look_during("plain lookup over a rise", pc, 0, load_request(
                  pc, 0, 'h0500, 1'b0, 121, 4, make_info(1, 2, 1, 3)), 1'b0, no_info());
      look(pc, 0);
      expect_seen("rise kept", 1'b1, make_info(1, 3, 1, 3));
      end_test();
    endtask

    // RANDOM TEST
    typedef struct {
      int pattern;
      int history;
      int row;
    } due_t;

    // Loads waiting for their row, oldest first
    function void schedule(ref due_t due[$], input int pattern, input int history, input int row);
      due_t entry;
      int   at;
      entry.pattern = pattern;
      entry.history = history;
      entry.row = row;
      at = due.size();
      while (at > 0 && due[at-1].row > row) at--;
      due.insert(at, entry);
    endfunction

    task test_random(int run);
      int pattern_pc[Patterns];
      int pattern_addr[Patterns];
      int pattern_dist[Patterns];
      int pattern_store_slot[Patterns];
      int pattern_load_slot[Patterns];
      bit pattern_fp[Patterns];
      int pattern_kind[Patterns];  // 0 sd or fsd, 1 narrower store, 2 load
      int history_pool[Histories];
      int addr_pool[AddrPool];
      info_t last_info[Patterns][Histories];
      bit have_info[Patterns][Histories];
      due_t due[$];
      int row;
      int reset_at[2];
      int looked_pattern;
      int looked_history;
      int dist_choice[10];

      dist_choice = '{0, 1, 1, 2, 3, 5, 8, 41, 42, 60};
      begin_test($sformatf("random.%0d", run), 1'b0);
      for (int a = 0; a < AddrPool; a++) addr_pool[a] = draw(1 << AddrBits);
      addr_pool[1] = addr_pool[0] ^ 2;  // same bank
      addr_pool[2] = addr_pool[0] ^ 1;  // other bank
      for (int h = 0; h < Histories; h++) history_pool[h] = draw(1 << HistBits);
      for (int p = 0; p < Patterns; p++) begin
        pattern_pc[p] = draw(1 << PcBits);
        pattern_addr[p] = addr_pool[draw(AddrPool)];
        pattern_dist[p] = dist_choice[draw(10)];
        pattern_fp[p] = chance(30);
        pattern_kind[p] = chance(70) ? 0 : chance(50) ? 1 : 2;
        pattern_load_slot[p] = 1 + draw(W - 1);
        pattern_store_slot[p] = draw(W);
        if (pattern_dist[p] == 0) pattern_store_slot[p] = draw(pattern_load_slot[p]);
        for (int h = 0; h < Histories; h++) have_info[p][h] = 1'b0;
      end
      row = draw(SeqRows);
      reset_at[0] = RandomCycles / 3 + draw(1000);
      reset_at[1] = 2 * RandomCycles / 3 + draw(1000);

      for (int c = 0; c < RandomCycles; c++) begin
        request_t request;
        if (c == reset_at[0] || c == reset_at[1]) begin
          apply_reset(1 + draw(3));
          due.delete();
          for (int p = 0; p < Patterns; p++) begin
            for (int h = 0; h < Histories; h++) have_info[p][h] = 1'b0;
          end
        end

        // Lookup
        looked_pattern = -1;
        looked_history = 0;
        if (chance(45)) begin
          next_lookup = 1'b1;
          next_lookup_first = chance(12);
          next_lookup_load = chance(90);
          looked_history = draw(Histories);
          next_history = chance(90) ? history_pool[looked_history] : draw(1 << HistBits);
          if (chance(85) && next_history == history_pool[looked_history]) begin
            looked_pattern = draw(Patterns);
            next_pc = pattern_pc[looked_pattern];
          end else begin
            next_pc = draw(1 << PcBits);
          end
        end

        // Training in commit order, one sequence row after another
        if (chance(40)) begin
          request = '{default: 0};
          request.load_row = row % SeqRows;
          request.store_row = row % SeqRows;
          while (due.size() != 0 && due[0].row < row - 60) void'(due.pop_front());
          if (due.size() != 0 && due[0].row <= row) begin
            due_t next_due;
            next_due = due.pop_front();
            request.load_valid = 1'b1;
            request.load_pc = pattern_pc[next_due.pattern];
            request.history = history_pool[next_due.history];
            request.load_addr = pattern_addr[next_due.pattern];
            request.load_fp = pattern_fp[next_due.pattern];
            request.load_slot = pattern_load_slot[next_due.pattern];
            if (have_info[next_due.pattern][next_due.history] && chance(85)) begin
              request.info = last_info[next_due.pattern][next_due.history];
              request.info.mismatch = chance(5);
            end else if (chance(50)) begin
              request.info =
                  make_info(draw(Tables), draw(MaxConf + 1), draw(R), draw(W), chance(5));
            end
          end else if (chance(15)) begin
            request.load_valid = 1'b1;
            request.load_pc = chance(50) ? pattern_pc[draw(Patterns)] : draw(1 << PcBits);
            request.history = history_pool[draw(Histories)];
            request.load_addr = addr_pool[draw(AddrPool)];
            request.load_fp = chance(30);
            request.load_slot = draw(W);
            if (chance(50))
              request.info = make_info(draw(Tables), draw(MaxConf + 1), draw(R), draw(W));
          end

          if (chance(50)) begin
            int p;
            int h;
            p = draw(Patterns);
            h = draw(Histories);
            if (pattern_kind[p] == 2) begin
              if (!request.load_valid) begin
                request.load_valid = 1'b1;
                request.load_pc = draw(1 << PcBits);
                request.history = history_pool[h];
                request.load_addr = pattern_addr[p];
                request.load_fp = pattern_fp[p];
                request.load_slot = pattern_store_slot[p];
                schedule(due, p, h, row + pattern_dist[p] + 1);
              end
            end else begin
              request.store_valid = 1'b1;
              request.store_wide = pattern_kind[p] == 0;
              request.store_fp = pattern_fp[p];
              request.store_addr = pattern_addr[p];
              request.store_slot = pattern_store_slot[p];
              if (pattern_dist[p] == 0 && !request.load_valid) begin
                request.load_valid = 1'b1;
                request.load_pc = pattern_pc[p];
                request.history = history_pool[h];
                request.load_addr = pattern_addr[p];
                request.load_fp = pattern_fp[p];
                request.load_slot = pattern_load_slot[p];
                if (have_info[p][h]) request.info = last_info[p][h];
              end else if (pattern_dist[p] != 0) begin
                schedule(due, p, h, row + pattern_dist[p]);
              end
            end
          end else if (chance(10)) begin
            request.store_valid = 1'b1;
            request.store_wide = chance(70);
            request.store_fp = chance(30);
            request.store_addr = addr_pool[draw(AddrPool)];
            request.store_slot = draw(W);
          end

          if (request.load_valid && request.store_valid
              && request.load_slot == request.store_slot) begin
            request.store_slot = (request.store_slot + 1) % W;
          end
          request.store_younger = request.store_slot > request.load_slot;

          // A few requests outside commit order, each still in one row
          if (chance(3)) begin
            request.load_row = draw(SeqRows);
            request.store_row = request.load_row;
            request.store_younger = chance(50);
          end

          // Another store of the commit, older than the trained one, in the load's row
          if (request.store_valid && request.store_slot > 0 && chance(20)) begin
            request.dropped_slot = draw(request.store_slot);
            if (request.load_valid && request.dropped_slot == request.load_slot) begin
              request.dropped_slot = (request.dropped_slot + 1) % request.store_slot;
            end
            if (!request.load_valid || request.dropped_slot != request.load_slot) begin
              request.store_dropped = 1'b1;
              request.dropped_row   = request.load_valid ? request.load_row : request.store_row;
            end
          end

          // The load's own barrier is the youngest dropped store older than it. Now and then a
          // second dropped store lies below a load whose other dropped store is younger.
          if (request.load_valid && request.store_dropped) begin
            if (request.dropped_slot < request.load_slot) begin
              request.older_dropped = 1'b1;
              request.older_slot = request.dropped_slot;
            end else if (request.load_slot > 0 && chance(50)) begin
              request.older_dropped = 1'b1;
              request.older_slot = draw(request.load_slot);
            end
          end

          if (request.load_valid || request.store_valid) begin
            next_train   = 1'b1;
            next_request = request;
          end
          if (chance(70)) row += 1;
          else if (chance(50)) row += 0;
          else if (chance(90)) row += 2 + draw(3);
          else row += 40 + draw(20);
        end

        cycle();
        if (looked_pattern >= 0 && looked_history < Histories && model.held_valid) begin
          last_info[looked_pattern][looked_history] = model.held;
          have_info[looked_pattern][looked_history] = 1'b1;
        end
      end
      end_test();
    endtask

    // Minimum counts that show the random runs reached each rule
    function void check_coverage();
      string names[$];
      int minimum[$];
      names = '{
          "lookup_made",
          "confident",
          "provider_0",
          "provider_1",
          "provider_2",
          "lookup_abandoned",
          "lookup_in_sweep",
          "lookup_no_load",
          "train_equal",
          "train_differ_fall",
          "train_differ_replace",
          "train_invalid",
          "train_mismatch",
          "train_unchanged",
          "allocate_1",
          "allocate_2",
          "sdt_bank_drop",
          "sdt_bank_drop_older_store",
          "sdt_same_entry",
          "sdt_both_write",
          "sdt_forward",
          "sdt_store_narrow",
          "actual_from_load",
          "far",
          "class_differs",
          "row_wrap",
          "sweep_drop",
          "barrier_update",
          "barrier_own",
          "barrier_own_below_younger",
          "barrier_blocks",
          "barrier_passes",
          "barrier_same_row",
          "first_drops_writes",
          "first_no_writes",
          "first_no_load",
          "age_clear",
          "age_lane_spared",
          "age_read_waited",
          "age_read_forced",
          "age_displaces_load",
          "age_displaces_store",
          "barrier_retired"
      };
      minimum = '{
          2000,
          200,
          200,
          100,
          100,
          50,
          50,
          50,
          100,
          50,
          50,
          50,
          10,
          50,
          50,
          50,
          10,
          10,
          10,
          10,
          10,
          20,
          20,
          20,
          20,
          5,
          5,
          100,
          50,
          20,
          20,
          50,
          5,
          20,
          20,
          5,
          60,
          20,
          2000,
          10,
          5,
          5,
          150
      };
      foreach (names[k]) begin
        $display("COVER %s %0d", names[k], model.count(names[k]));
        if (model.count(names[k]) < minimum[k]) begin
          test_name = "coverage";
          fail($sformatf("%s reached %0d, under %0d", names[k], model.count(names[k]), minimum[k]));
        end
      end
    endfunction

    function new(virtual rmr_bypass_pred_if bus_if);
      bus = bus_if;
    endfunction

    // MAIN
    task run();
      int unsigned plus_seed;
      if (!$value$plusargs("seed=%d", plus_seed)) plus_seed = 1;
      if (!$value$plusargs("max_printed=%d", max_printed)) max_printed = 40;
      $display("seed %0d", plus_seed);
      rng = 64'h9e37_79b9_7f4a_7c15 ^ longint'(plus_seed);
      model = new();
      errors = 0;
      checks = 0;
      printed = 0;
      cycle_count = 0;
      test_name = "start";
      bus.rst_n = 1'b0;
      set_idle();
      drive(1'b1);
      repeat (2) @(posedge bus.clk);
      #1;

      test_sweep();
      test_sweep_restart();
      test_provider();
      test_confidence();
      test_abandon();
      test_hold();
      test_bank();
      test_forward();
      test_producers();
      test_row();
      test_barrier();
      test_barrier_reset();
      test_wrap();
      test_barrier_age();
      test_first();
      model.coverage.delete();
      for (int run = 0; run < RandomRuns; run++) test_random(run);
      check_coverage();

      foreach (summary[k]) $display("%s", summary[k]);
      $display("cycles %0d checks %0d errors %0d", cycle_count, checks, errors);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("PASS");
      $finish;
    endtask
  endclass
  /* verilator lint_on DECLFILENAME */

  initial begin
    bench tb;
    tb = new(pins);
    tb.run();
  end

endmodule
