module rmr_free_list_tb;
  import rmr_pkg::*;

  localparam int unsigned Envs = 4;
  localparam int unsigned Cycles = 60000;
  localparam int unsigned ResetHold = 3;
  localparam int unsigned FirstReset = 18000;
  localparam int unsigned SecondReset = 39000;

  // One list per instance of rmr_rat: integer and FP of the default build,
  // then integer and FP of the formal build.
  function automatic rmr_cfg_t env_cfg(int unsigned env);
    return (env < 2) ? RmrCfgDefault : RmrCfgFormal;
  endfunction

  function automatic int unsigned env_entries(int unsigned env);
    case (env)
      0: return RmrCfgDefault.IntPhysRegs - 1;
      1: return RmrCfgDefault.FpPhysRegs;
      2: return RmrCfgFormal.IntPhysRegs - 1;
      default: return RmrCfgFormal.FpPhysRegs;
    endcase
  endfunction

  function automatic int unsigned env_first_free(int unsigned env);
    case (env)
      0: return 1;
      1: return RmrCfgDefault.FpArchRegs;
      2: return 1;
      default: return RmrCfgFormal.FpArchRegs;
    endcase
  endfunction

  function automatic int unsigned env_init_count(int unsigned env);
    case (env)
      0: return RmrCfgDefault.IntPhysRegs - 1;
      1: return RmrCfgDefault.FpPhysRegs - RmrCfgDefault.FpArchRegs;
      2: return RmrCfgFormal.IntPhysRegs - 1;
      default: return RmrCfgFormal.FpPhysRegs - RmrCfgFormal.FpArchRegs;
    endcase
  endfunction

  // CLOCK, RESET AND SEED
  logic clk;
  /* verilator lint_off SYNCASYNCNET */
  // The list's assertions read the reset in their disable clause.
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint unsigned seed;
  int unsigned cycle;
  logic [Envs-1:0] env_done;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #5 clk = 1'b1;
      cycle++;
      #5 clk = 1'b0;
    end
  end

  // Reset is raised and dropped two time units after a rising edge, while
  // every list is busy.
  initial begin
    int unsigned plus_seed;
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", plus_seed)) begin
      seed = longint'(plus_seed);
    end else begin
      seed = longint'($urandom);
    end
    $display("seed %0d", seed);

    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    wait (cycle == FirstReset);
    #2 rst_n = 1'b0;
    repeat (ResetHold) @(posedge clk);
    #2 rst_n = 1'b1;

    wait (cycle == SecondReset);
    #2 rst_n = 1'b0;
    repeat (ResetHold) @(posedge clk);
    #2 rst_n = 1'b1;

    wait (&env_done);
    $display("PASS");
    $finish;
  end

  // ENVIRONMENTS
  for (genvar g = 0; g < Envs; g++) begin : g_env
    localparam rmr_cfg_t Cfg = env_cfg(g);
    localparam int unsigned Entries = env_entries(g);
    localparam int unsigned FirstFree = env_first_free(g);
    localparam int unsigned InitCount = env_init_count(g);
    localparam int unsigned W = Cfg.Width;
    localparam int unsigned Snapshots = Cfg.Snapshots;
    localparam int unsigned PregBits = rmr_preg_bits(Cfg);
    localparam int unsigned CountBits = rmr_count_bits(Cfg);
    localparam int unsigned SnapBits = rmr_snap_bits(Cfg);
    localparam int unsigned FreeCountBits = rmr_free_count_bits(Cfg);
    // The list is laid out in W banks by position, rounded up to whole rows.
    // Only coverage uses this, to count the crossings of the end of the ring.
    localparam int unsigned Ring = ((Entries + W - 1) / W) * W;
    localparam int unsigned Patterns = 1 << W;

    // DUT
    logic [            W-1:0][PregBits-1:0] window;
    logic [    CountBits-1:0]               window_count;
    logic [    CountBits-1:0]               pop_count;  // base and extra together
    logic [    CountBits-1:0]               extra_count;
    logic [    CountBits-1:0]               idle_count;  // offered while nothing is popped
    logic [    CountBits-1:0]               idle_extra;
    logic                                   pop_take;
    logic [    CountBits-1:0]               pop_request;
    logic [            W-1:0]               pop_extra;  // thermometer of the extra count
    logic                                   snap_capture;
    logic [     SnapBits-1:0]               snap_id;
    logic [    CountBits-1:0]               snap_pops;
    logic                                   restore;
    logic [     SnapBits-1:0]               restore_id;
    logic [    CountBits-1:0]               return_count;
    logic                                   copy;
    logic [            W-1:0]               release_valid;
    logic [            W-1:0][PregBits-1:0] release_preg;
    logic [    CountBits-1:0]               commit_pops;
    logic [FreeCountBits-1:0]               free_count;

    rmr_free_list #(
        .Cfg      (Cfg),
        .Entries  (Entries),
        .FirstFree(FirstFree),
        .InitCount(InitCount)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .window_o       (window),
        .window_count_o (window_count),
        .pop_count_i    (pop_request),
        .pop_extra_i    (pop_extra),
        .pop_i          (pop_take),
        .snap_capture_i (snap_capture),
        .snap_id_i      (snap_id),
        .snap_pops_i    (W'((1 << snap_pops) - 1)),
        .restore_i      (restore),
        .restore_id_i   (restore_id),
        .return_count_i (return_count),
        .copy_i         (copy),
        .release_valid_i(release_valid),
        .release_preg_i (release_preg),
        .commit_pops_i  (commit_pops),
        .free_count_o   (free_count)
    );

    // REFERENCE MODEL
    // The queue runs from the committed head to the tail. The first
    // speculative entries of it have been handed out and the rest are free.
    typedef int unsigned preg_queue_t[$];
    typedef int unsigned histogram_t[W+1];
    typedef int unsigned rotation_t[W][W+1];  // list position mod W, then count
    typedef int unsigned bank_count_t[W];
    typedef int unsigned pattern_count_t[Patterns];
    typedef enum logic [1:0] {
      JumpRestore,
      JumpReturn,
      JumpCopy,
      JumpKinds
    } jump_kind_e;
    typedef int unsigned jump_rotation_t[JumpKinds][W];
    typedef int unsigned jump_wrap_t[JumpKinds];
    typedef longint unsigned position_t[Snapshots];
    typedef bit flag_t[Snapshots];
    typedef enum int unsigned {
      ShortDrain,
      ShortRelease,
      ShortRefill,
      ShortFull
    } short_step_e;

    preg_queue_t list;
    int unsigned speculative;
    longint unsigned committed_pos;
    int unsigned window_expected;
    preg_queue_t in_use;  // committed registers that may be released
    position_t snap_pos;
    flag_t snap_live;

    // STIMULUS STATE
    longint unsigned rng;
    int unsigned phase;
    int unsigned phase_left;
    short_step_e short_step;
    int unsigned short_target;
    int unsigned walk_left;
    bit after_reset;
    bit in_reset;
    bit done;

    // COVERAGE
    histogram_t pops_seen;
    histogram_t releases_seen;
    int unsigned release_holes;
    int unsigned captures;
    int unsigned restores;
    int unsigned returns;
    int unsigned copies;
    int unsigned restore_with_release;
    int unsigned return_with_release;
    int unsigned copy_with_release;
    int unsigned commit_in_recovery;
    int unsigned refill_pops;
    int unsigned empty_cycles;
    int unsigned full_cycles;
    int unsigned resets;
    int unsigned first_cycle_pops;
    int unsigned short_cases;
    histogram_t extra_seen;
    int unsigned capture_past_base;  // snapshot pops that include extra pops
    rotation_t pop_rotation;
    rotation_t release_rotation;
    bank_count_t hole_rotation;
    pattern_count_t patterns_seen;
    jump_rotation_t jump_rotation;
    jump_wrap_t jump_wraps;
    int unsigned pop_wraps;
    int unsigned release_wraps;
    int unsigned commit_wraps;

    function automatic int unsigned draw(int unsigned bound);
      rng = rng ^ (rng << 13);
      rng = rng ^ (rng >> 7);
      rng = rng ^ (rng << 17);
      return (bound == 0) ? 0 : int'(rng % longint'(bound));
    endfunction

    function automatic int unsigned min2(int unsigned a, int unsigned b);
      return (a < b) ? a : b;
    endfunction

    function automatic int unsigned bank_of(longint unsigned position);
      return int'(position % longint'(W));
    endfunction

    function automatic longint unsigned lap_of(longint unsigned position);
      return position / longint'(Ring);
    endfunction

    function automatic int unsigned free_now();
      return list.size() - speculative;
    endfunction

    function automatic void model_reset();
      short_step = ShortDrain;
      list.delete();
      in_use.delete();
      for (int unsigned k = 0; k < InitCount; k++) begin
        list.push_back(FirstFree + k);
      end
      for (int unsigned r = FirstFree - (Entries - InitCount); r < FirstFree; r++) begin
        in_use.push_back(r);
      end
      speculative = 0;
      committed_pos = 0;
      window_expected = min2(W, InitCount);
      for (int unsigned s = 0; s < Snapshots; s++) begin
        snap_live[s] = 1'b0;
      end
      walk_left = 0;
    endfunction

    function automatic void clear_coverage();
      for (int unsigned n = 0; n <= W; n++) begin
        pops_seen[n] = 0;
        releases_seen[n] = 0;
        extra_seen[n] = 0;
      end
      release_holes = 0;
      captures = 0;
      restores = 0;
      returns = 0;
      copies = 0;
      restore_with_release = 0;
      return_with_release = 0;
      copy_with_release = 0;
      commit_in_recovery = 0;
      refill_pops = 0;
      empty_cycles = 0;
      full_cycles = 0;
      resets = 0;
      first_cycle_pops = 0;
      short_cases = 0;
      capture_past_base = 0;
      pop_wraps = 0;
      release_wraps = 0;
      commit_wraps = 0;
      for (int unsigned b = 0; b < W; b++) begin
        hole_rotation[b] = 0;
        for (int unsigned n = 0; n <= W; n++) begin
          pop_rotation[b][n] = 0;
          release_rotation[b][n] = 0;
        end
        for (int unsigned kind = 0; kind < JumpKinds; kind++) begin
          jump_rotation[kind][b] = 0;
        end
      end
      for (int unsigned kind = 0; kind < JumpKinds; kind++) begin
        jump_wraps[kind] = 0;
      end
      for (int unsigned pattern = 0; pattern < Patterns; pattern++) begin
        patterns_seen[pattern] = 0;
      end
    endfunction

    function automatic void check();
      if (int'(free_count) != free_now()) begin
        $fatal(1, "env %0d cycle %0d: free_count_o %0d, expected %0d", g, cycle, free_count,
               free_now());
      end
      if (int'(window_count) != window_expected) begin
        $fatal(1, "env %0d cycle %0d: window_count_o %0d, expected %0d", g, cycle, window_count,
               window_expected);
      end
      for (int unsigned k = 0; k < window_expected; k++) begin
        if (int'(window[k]) != list[speculative+k]) begin
          $fatal(1, "env %0d cycle %0d: window_o[%0d] p%0d, expected p%0d", g, cycle, k, window[k],
                 list[speculative+k]);
        end
      end
    endfunction

    // A group that waits offers its count without popping, so a cycle without pops offers random
    // counts with the pop low. A popping group splits its count into a base and a late extra.
    assign pop_take    = pop_count != '0 || snap_capture;
    assign pop_request = pop_take ? pop_count - extra_count : idle_count;
    assign pop_extra   = W'((1 << (pop_take ? extra_count : idle_extra)) - 1);

    function automatic void drive_idle();
      pop_count     = '0;
      extra_count   = '0;
      idle_count    = CountBits'(draw(W + 1));
      idle_extra    = CountBits'(draw(W + 1));
      snap_capture  = 1'b0;
      snap_id       = '0;
      snap_pops     = '0;
      restore       = 1'b0;
      restore_id    = '0;
      return_count  = '0;
      copy          = 1'b0;
      release_valid = '0;
      release_preg  = '0;
      commit_pops   = '0;
    endfunction

    // Inputs are random while the list is in reset, which must ignore them.
    function automatic void drive_noise();
      pop_count     = CountBits'(draw(W + 1));
      extra_count   = CountBits'(draw(int'(pop_count) + 1));
      idle_count    = CountBits'(draw(W + 1));
      idle_extra    = CountBits'(draw(W + 1));
      snap_capture  = 1'(draw(2));
      snap_id       = SnapBits'(draw(Snapshots));
      snap_pops     = CountBits'(draw(W + 1));
      restore       = 1'(draw(2));
      restore_id    = SnapBits'(draw(Snapshots));
      return_count  = CountBits'(draw(W + 1));
      copy          = 1'(draw(2));
      release_valid = W'(draw(1 << W));
      for (int unsigned l = 0; l < W; l++) begin
        release_preg[l] = PregBits'(draw(1 << PregBits));
      end
      commit_pops = CountBits'(draw(W + 1));
    endfunction

    // SHORT WINDOW CASE
    // The list is drained below W registers and left until the window holds
    // them all. W releases land, the short window is popped in the next cycle,
    // and the cycle after that pops W. A window refilled from the head alone
    // would be short there by the registers popped.
    function automatic int unsigned short_pops(int unsigned limit);
      int unsigned free_start;
      free_start = free_now();
      case (short_step)
        ShortDrain: return (free_start > short_target) ? min2(limit, free_start - short_target) : 0;
        ShortRefill: return 1 + draw(limit);
        ShortFull: return limit;
        default: return 0;
      endcase
    endfunction

    function automatic int unsigned short_releases(int unsigned limit);
      int unsigned free_start;
      free_start = free_now();
      case (short_step)
        ShortDrain: return (free_start < short_target) ? min2(limit, short_target - free_start) : 0;
        ShortRelease: return limit;
        default: return 0;
      endcase
    endfunction

    function automatic int unsigned pick_pops(int unsigned limit);
      case (phase)
        1: return (draw(10) < 8) ? limit : draw(limit + 1);
        2: return (draw(10) < 9) ? 0 : draw(limit + 1);
        3: return draw(limit + 1);
        default: return short_pops(limit);
      endcase
    endfunction

    function automatic int unsigned pick_releases(int unsigned limit);
      case (phase)
        1: return (draw(10) < 1) ? draw(limit + 1) : 0;
        2: return limit;
        3: return draw(limit + 1);
        default: return short_releases(limit);
      endcase
    endfunction

    function automatic int unsigned recovery_percent();
      case (phase)
        0: return 3;
        1: return 1;
        2: return 0;
        3: return 25;
        default: return 0;
      endcase
    endfunction

    // One cycle: choose legal inputs from the model, drive them and advance
    // the model to the state after the coming clock edge.
    function automatic void step();
      int unsigned free_start;
      int unsigned pops;
      int unsigned spec_next;
      int unsigned commits;
      int unsigned release_count;
      preg_queue_t live_ids;
      preg_queue_t free_ids;
      preg_queue_t lanes;
      int unsigned kind;
      bit jump;
      longint unsigned head_pos;
      longint unsigned head_start;
      longint unsigned tail_start;
      jump_kind_e jump_kind;

      drive_idle();
      head_start = committed_pos + longint'(speculative);
      tail_start = committed_pos + longint'(list.size());
      jump_kind = JumpKinds;
      free_start = free_now();
      pops = 0;
      spec_next = speculative;
      jump = 1'b0;

      if (phase_left == 0) begin
        phase = draw(5);
        phase_left = (phase == 4) ? 4 * Entries + 100 : 20 + draw(300);
        short_step = ShortDrain;
        short_target = 1 + draw(W - 1);
      end
      phase_left--;

      // Short-window case steps
      if (phase == 4) begin
        case (short_step)
          ShortDrain: begin
            if (walk_left == 0 && free_start == short_target && window_expected == short_target
                && in_use.size() >= W) begin
              short_step = ShortRelease;
            end
          end
          ShortRelease: short_step = ShortRefill;
          ShortRefill: begin
            if (window_expected != W) begin
              $fatal(1, "env %0d cycle %0d: short-window case has a window of %0d, expected %0d",
                     g, cycle, window_expected, W);
            end
            short_step = ShortFull;
            short_cases++;
            phase_left = 0;
          end
          default: ;
        endcase
      end

      for (int unsigned s = 0; s < Snapshots; s++) begin
        if (snap_live[s]) live_ids.push_back(s);
        else free_ids.push_back(s);
      end

      // Recovery
      if (walk_left > 0 && speculative > 0) begin
        walk_left--;
        return_count = CountBits'(1 + draw(min2(W, speculative)));
        jump = 1'b1;
      end else if (!after_reset && draw(100) < recovery_percent()) begin
        kind = draw(5);
        if (kind < 2 && live_ids.size() > 0) begin
          restore = 1'b1;
          restore_id = SnapBits'(live_ids[draw(live_ids.size())]);
          walk_left = draw(4);
          jump = 1'b1;
        end else if (kind < 4 && speculative > 0) begin
          return_count = CountBits'(1 + draw(min2(W, speculative)));
          walk_left = draw(4);
          jump = 1'b1;
        end else if (kind == 4) begin
          copy = 1'b1;
          jump = 1'b1;
        end
      end
      walk_left = jump ? walk_left : 0;

      if (restore) begin
        spec_next = int'(snap_pos[restore_id] - committed_pos);
        restores++;
        jump_kind = JumpRestore;
      end else if (copy) begin
        spec_next = 0;
        copies++;
        jump_kind = JumpCopy;
      end else if (return_count != '0) begin
        spec_next = speculative - int'(return_count);
        returns++;
        jump_kind = JumpReturn;
      end

      // Bank of the new head, and a move back across the end of the ring
      if (jump) begin
        head_pos = committed_pos + longint'(spec_next);
        jump_rotation[jump_kind][bank_of(head_pos)]++;
        if (lap_of(head_pos) != lap_of(head_start)) jump_wraps[jump_kind]++;
      end

      // Pops and snapshot capture
      if (!jump) begin
        pops = after_reset ? window_expected : pick_pops(window_expected);
        pop_count = CountBits'(pops);
        extra_count = CountBits'((draw(3) == 0) ? 0 : draw(pops + 1));
        spec_next = speculative + pops;
        extra_seen[extra_count]++;
        if (free_ids.size() > 0 && draw(5) == 0) begin
          snap_capture = 1'b1;
          snap_id = SnapBits'(free_ids[draw(free_ids.size())]);
          snap_pops = CountBits'(draw(pops + 1));
          captures++;
          if (snap_pops > pop_count - extra_count) capture_past_base++;
        end
        pops_seen[pops]++;
        pop_rotation[bank_of(head_start)][pops]++;
        if (lap_of(head_start + longint'(pops)) != lap_of(head_start)) pop_wraps++;
        if (window_expected < W && pops > 0) refill_pops++;
        if (after_reset && pops > 0) first_cycle_pops++;
      end

      // Commit of registers handed out before this cycle
      if (!copy) begin
        commits = min2(W, min2(speculative, spec_next));
        commits = (phase == 2 || phase == 4) ? commits : draw(commits + 1);
        commit_pops = CountBits'(commits);
        if (lap_of(committed_pos + longint'(commits)) != lap_of(committed_pos)) commit_wraps++;
        if (commits > 0 && jump) commit_in_recovery++;
      end else begin
        commits = 0;
      end

      // Releases on random lanes
      release_count = pick_releases(min2(W, in_use.size()));
      for (int unsigned l = 0; l < W; l++) begin
        lanes.push_back(l);
        release_preg[l] = PregBits'(draw(1 << PregBits));
      end
      for (int unsigned l = W - 1; l > 0; l--) begin
        int unsigned other;
        int unsigned lane;
        other = draw(l + 1);
        lane = lanes[l];
        lanes[l] = lanes[other];
        lanes[other] = lane;
      end
      for (int unsigned j = 0; j < release_count; j++) begin
        release_valid[lanes[j]] = 1'b1;
      end
      for (int unsigned l = 0; l < W; l++) begin
        if (release_valid[l]) begin
          int unsigned at;
          at = draw(in_use.size());
          release_preg[l] = PregBits'(in_use[at]);
          in_use.delete(at);
        end
      end
      releases_seen[release_count]++;
      release_rotation[bank_of(tail_start)][release_count]++;
      patterns_seen[release_valid]++;
      if (lap_of(tail_start + longint'(release_count)) != lap_of(tail_start)) release_wraps++;
      if ((release_valid & (release_valid + W'(1))) != '0) begin
        release_holes++;
        hole_rotation[bank_of(tail_start)]++;
      end
      if (release_count > 0) begin
        if (restore) restore_with_release++;
        if (copy) copy_with_release++;
        if (return_count != '0) return_with_release++;
      end
      if (free_start == 0) empty_cycles++;
      if (free_start == Entries) full_cycles++;

      // Model: window, snapshot, head, commit, tail
      // The window of the next cycle holds the registers on the list at the
      // start of this one less those popped, and at most W.
      if (jump) window_expected = 0;
      else window_expected = min2(W, free_start - pops);

      if (snap_capture) begin
        snap_pos[snap_id]  = committed_pos + longint'(speculative) + longint'(snap_pops);
        snap_live[snap_id] = 1'b1;
      end

      speculative = spec_next;
      for (int unsigned c = 0; c < commits; c++) begin
        in_use.push_back(list.pop_front());
      end
      committed_pos += longint'(commits);
      speculative -= commits;

      for (int unsigned l = 0; l < W; l++) begin
        if (release_valid[l]) list.push_back(int'(release_preg[l]));
      end

      // Snapshots squashed, committed past or resolved
      head_pos = committed_pos + longint'(speculative);
      for (int unsigned s = 0; s < Snapshots; s++) begin
        if (copy || snap_pos[s] > head_pos || snap_pos[s] < committed_pos || draw(40) == 0) begin
          snap_live[s] = 1'b0;
        end
      end

      after_reset = 1'b0;
    endfunction

    function automatic void report();
      $display(
          "env %0d: %0d entries, %0d laps of %0d positions since reset, captures %0d, restores %0d, returns %0d, copies %0d, empty %0d, full %0d, refill pops %0d, short-window cases %0d",
          g, Entries, lap_of(committed_pos), Ring, captures, restores, returns, copies,
          empty_cycles, full_cycles, refill_pops, short_cases);
      $display("env %0d: crossings of the ring end by pops %0d, releases %0d, commits %0d, restores %0d, returns %0d, copies %0d",
               g, pop_wraps, release_wraps, commit_wraps, jump_wraps[JumpRestore],
               jump_wraps[JumpReturn], jump_wraps[JumpCopy]);
      for (int unsigned n = 0; n <= W; n++) begin
        if (pops_seen[n] == 0) $fatal(1, "env %0d: never popped %0d", g, n);
        if (releases_seen[n] == 0) $fatal(1, "env %0d: never released %0d", g, n);
        if (extra_seen[n] == 0) $fatal(1, "env %0d: never popped %0d late", g, n);
      end
      if (capture_past_base == 0) begin
        $fatal(1, "env %0d: no snapshot took pops past the base count", g);
      end
      if (release_holes == 0) $fatal(1, "env %0d: no release with holes", g);
      if (captures == 0 || restores == 0 || returns == 0 || copies == 0) begin
        $fatal(1, "env %0d: a recovery kind was never driven", g);
      end
      if (restore_with_release == 0 || return_with_release == 0 || copy_with_release == 0) begin
        $fatal(1, "env %0d: a recovery never met a release", g);
      end
      if (commit_in_recovery == 0) $fatal(1, "env %0d: no commit beside a recovery", g);
      if (refill_pops == 0) $fatal(1, "env %0d: never popped from a short window", g);
      if (short_cases == 0) $fatal(1, "env %0d: the short-window case never completed", g);
      if (empty_cycles == 0 || full_cycles == 0) $fatal(1, "env %0d: never empty or never full", g);
      if (committed_pos < 2 * Ring) $fatal(1, "env %0d: the list did not wrap twice", g);
      if (pop_wraps == 0 || release_wraps == 0 || commit_wraps == 0) begin
        $fatal(1, "env %0d: pops %0d, releases %0d and commits %0d across the end of the ring", g,
               pop_wraps, release_wraps, commit_wraps);
      end
      for (int unsigned kind = 0; kind < JumpKinds; kind++) begin
        if (jump_wraps[kind] == 0) begin
          $fatal(1, "env %0d: no %s moved the head back across the end of the ring", g,
                 jump_kind_e'(kind) == JumpRestore ? "restore" :
                 jump_kind_e'(kind) == JumpReturn ? "walk return" : "exception copy");
        end
      end
      for (int unsigned b = 0; b < W; b++) begin
        for (int unsigned n = 1; n <= W; n++) begin
          if (pop_rotation[b][n] == 0) $fatal(1, "env %0d: never popped %0d at head bank %0d", g, n, b);
          if (release_rotation[b][n] == 0) begin
            $fatal(1, "env %0d: never released %0d at tail bank %0d", g, n, b);
          end
        end
        if (hole_rotation[b] == 0) $fatal(1, "env %0d: no release with holes at tail bank %0d", g, b);
        for (int unsigned kind = 0; kind < JumpKinds; kind++) begin
          if (jump_rotation[kind][b] == 0) begin
            $fatal(1, "env %0d: no recovery of kind %0d left the head in bank %0d", g, kind, b);
          end
        end
      end
      for (int unsigned pattern = 0; pattern < Patterns; pattern++) begin
        if (patterns_seen[pattern] == 0) $fatal(1, "env %0d: release lanes %b never seen", g, W'(pattern));
      end
      if (resets < 3 || first_cycle_pops < 3) begin
        $fatal(1, "env %0d: %0d resets, %0d pops just after one", g, resets, first_cycle_pops);
      end
    endfunction

    assign env_done[g] = done;

    // Checks are made at the falling edge on the state of the last rising
    // edge, and the next inputs are driven at once.
    initial begin
      done = 1'b0;
      in_reset = 1'b0;
      clear_coverage();
      drive_idle();
      phase = 0;
      phase_left = 0;
      after_reset = 1'b0;
      @(negedge clk);
      rng = (seed + 1) * 64'h9e37_79b9_7f4a_7c15 + longint'(g + 1);
      if (rng == 0) rng = 1;
      repeat (Cycles) begin
        if (!rst_n) begin
          model_reset();
          check();
          drive_noise();
          after_reset = 1'b1;
          if (!in_reset) resets++;
          in_reset = 1'b1;
        end else begin
          in_reset = 1'b0;
          check();
          step();
        end
        @(negedge clk);
      end
      report();
      done = 1'b1;
    end
  end

endmodule
