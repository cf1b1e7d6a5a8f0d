module gal_srch_store_tb;
  import gal_pkg::*;

  localparam int unsigned CycleLimit = 400000;

  logic                                          clk;
  logic                                          rst_n;
  logic                                          front_store_assign_valid;
  gal_srch_hyp_t                                 front_store_assign_hyp;
  logic                                          store_front_room;
  logic          [ EngineCount-1:0]              front_store_verdict_valid;
  logic          [ EngineCount-1:0][HypTagW-1:0] front_store_verdict_tag;
  logic          [ EngineCount-1:0]              front_store_verdict_dropped;
  gal_verdict_t  [ EngineCount-1:0]              front_store_verdict;
  logic          [SrchJobSlots-1:0]              job_stop;
  logic                                          store_hit_valid;
  logic                                          hit_store_ready;
  gal_srch_hyp_t                                 store_hit_hyp;
  gal_verdict_t                                  store_hit_verdict;
  logic          [SrchJobSlots-1:0]              store_top_job_busy;

  gal_srch_store u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .front_store_assign_valid   (front_store_assign_valid),
      .front_store_assign_hyp     (front_store_assign_hyp),
      .store_front_room           (store_front_room),
      .front_store_verdict_valid  (front_store_verdict_valid),
      .front_store_verdict_tag    (front_store_verdict_tag),
      .front_store_verdict_dropped(front_store_verdict_dropped),
      .front_store_verdict        (front_store_verdict),
      .job_stop                   (job_stop),
      .store_hit_valid            (store_hit_valid),
      .hit_store_ready            (hit_store_ready),
      .store_hit_hyp              (store_hit_hyp),
      .store_hit_verdict          (store_hit_verdict),
      .store_top_job_busy         (store_top_job_busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // reference queue, oldest number first

  typedef struct {
    gal_srch_hyp_t hyp;
    longint        assign_cycle;
    int            engine;
    longint        ready_cycle;
    bit            sent;
    bit            done;
    bit            skip;
    bit            stopped;
    gal_verdict_t  verdict;
  } number_t;

  typedef enum int {
    JOB_FREE,
    JOB_ASSIGN,
    JOB_WAIT
  } job_state_e;

  number_t                       numbers              [           $];
  job_state_e                    job_state            [SrchJobSlots];
  int                            job_left             [SrchJobSlots];
  int                            assign_job;
  logic       [     HypTagW-1:0] next_tag;

  // stimulus rates in percent, latency in cycles
  int                            assign_rate;
  int                            ready_rate;
  int                            verdict_rate;
  int                            stop_rate_tenths;
  int                            drop_rate;
  int                            abort_rate;
  int                            latency_max;
  int                            long_rate;
  int                            numbers_to_assign;

  string                         test_name;
  int                            seed;
  longint                        cycle;
  int                            errors;
  int                            committed;
  int                            removed;
  int                            stops;
  int                            room_low_cycles;
  int                            store_full_with_out;
  int                            stop_at_present;
  int                            stop_in_out_register;
  int                            stopped_discards;
  int                            back_to_back;
  bit                            last_take;
  logic       [SrchJobSlots-1:0] stop_raised;

  function automatic gal_srch_hyp_t random_hyp(input int job, input logic [HypTagW-1:0] tag);
    gal_srch_hyp_t hyp;
    hyp     = gal_srch_hyp_t'({$urandom, $urandom});
    hyp.job = SrchJobIdxW'(job);
    hyp.tag = tag;
    return hyp;
  endfunction

  function automatic gal_verdict_t random_verdict(input logic [HypTagW-1:0] tag);
    gal_verdict_t verdict;
    verdict = gal_verdict_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    verdict.tag = tag;
    verdict.aborted = ($urandom_range(99) < abort_rate);
    return verdict;
  endfunction

  function automatic void fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  // a number may leave unseen only if it was dropped, aborted or of a stopped job
  function automatic void remove_silent(input int index, input string reason);
    number_t number;
    number = numbers[index];
    if (!number.done) begin
      fail($sformatf(
           "number %0d of job %0d left the store before its verdict (%s)",
           number.hyp.tag,
           number.hyp.job,
           reason
           ));
    end else if (!number.skip && !number.stopped) begin
      fail($sformatf("number %0d of job %0d was lost (%s)", number.hyp.tag, number.hyp.job, reason
           ));
    end
    if (number.stopped && !number.skip) begin
      stopped_discards++;
    end
    removed++;
    numbers.delete(index);
  endfunction

  function automatic void check_commit();
    number_t number;
    while (numbers.size() > 0 && numbers[0].hyp.tag != store_hit_hyp.tag) begin
      remove_silent(0, $sformatf("number %0d committed after it", store_hit_hyp.tag));
    end
    if (numbers.size() == 0) begin
      fail($sformatf("number %0d committed and not outstanding", store_hit_hyp.tag));
      return;
    end
    number = numbers.pop_front();
    committed++;
    removed++;
    if (!number.done || number.skip) begin
      fail($sformatf(
           "number %0d committed with done %0b, dropped or aborted %0b",
           number.hyp.tag,
           number.done,
           number.skip
           ));
    end
    if (number.stopped || job_stop[number.hyp.job]) begin
      fail($sformatf(
           "number %0d of job %0d committed after its stop", number.hyp.tag, number.hyp.job));
    end
    if (store_hit_hyp != number.hyp) begin
      fail($sformatf(
           "number %0d hypothesis %p, expected %p", number.hyp.tag, store_hit_hyp, number.hyp));
    end
    if (store_hit_verdict.tag != number.hyp.tag || store_hit_verdict.aborted ||
        store_hit_verdict.hit != number.verdict.hit ||
        store_hit_verdict.rnti_index != number.verdict.rnti_index ||
        store_hit_verdict.abs_metric != number.verdict.abs_metric ||
        store_hit_verdict.payload != number.verdict.payload) begin
      fail($sformatf(
           "number %0d verdict %p, expected %p", number.hyp.tag, store_hit_verdict, number.verdict
           ));
    end
  endfunction

  // a job retires once the store holds none of its numbers
  function automatic void retire_jobs();
    for (int j = 0; j < SrchJobSlots; j++) begin
      if (job_state[j] == JOB_WAIT && !store_top_job_busy[j]) begin
        for (int i = numbers.size() - 1; i >= 0; i--) begin
          if (numbers[i].hyp.job == SrchJobIdxW'(j)) begin
            remove_silent(i, $sformatf("job %0d not busy", j));
          end
        end
        job_state[j] = JOB_FREE;
        job_stop[j]  = 1'b0;
      end
    end
  endfunction

  function automatic void check_busy();
    for (int i = 0; i < numbers.size(); i++) begin
      if (!numbers[i].done && numbers[i].assign_cycle < cycle &&
          !store_top_job_busy[numbers[i].hyp.job]) begin
        fail($sformatf(
             "job %0d not busy with number %0d waiting for its verdict",
             numbers[i].hyp.job,
             numbers[i].hyp.tag
             ));
      end
    end
  endfunction

  // inputs of one cycle, driven after the falling edge
  task automatic drive_cycle(input bit assign_allowed);
    bit engine_busy[EngineCount];
    int start;
    int job;

    front_store_assign_valid = 1'b0;
    front_store_assign_hyp = gal_srch_hyp_t'({$urandom, $urandom});
    front_store_verdict_valid = '0;
    front_store_verdict_dropped = EngineCount'($urandom);
    for (int e = 0; e < EngineCount; e++) begin
      front_store_verdict_tag[e] = HypTagW'($urandom);
      front_store_verdict[e] = random_verdict(front_store_verdict_tag[e]);
      engine_busy[e] = 1'b0;
    end
    hit_store_ready = ($urandom_range(99) < ready_rate);

    retire_jobs();

    // next job in order
    if (job_state[assign_job] != JOB_ASSIGN || job_left[assign_job] == 0 ||
        numbers_to_assign == 0) begin
      if (job_state[assign_job] == JOB_ASSIGN) begin
        job_state[assign_job] = JOB_WAIT;
      end
      job = (assign_job + 1) % SrchJobSlots;
      if (job_state[job] == JOB_FREE && numbers_to_assign > 0) begin
        assign_job = job;
        job_state[job] = JOB_ASSIGN;
        job_left[job] = $urandom_range(24, 1);
      end
    end

    // assignment
    if (assign_allowed && store_front_room && job_state[assign_job] == JOB_ASSIGN &&
        job_left[assign_job] > 0 && numbers_to_assign > 0 &&
        $urandom_range(
            99
        ) < assign_rate) begin
      number_t number;
      number.hyp = random_hyp(assign_job, next_tag);
      number.assign_cycle = cycle;
      number.engine = $urandom_range(EngineCount - 1);
      number.ready_cycle = cycle + 1 + longint'($urandom_range(latency_max));
      if ($urandom_range(99) < long_rate) begin
        number.ready_cycle += longint'($urandom_range(10 * latency_max));
      end
      number.sent = 1'b0;
      number.done = 1'b0;
      number.skip = 1'b0;
      number.stopped = 1'b0;
      number.verdict = random_verdict(next_tag);
      numbers.push_back(number);
      front_store_assign_valid = 1'b1;
      front_store_assign_hyp   = number.hyp;
      next_tag++;
      job_left[assign_job]--;
      numbers_to_assign--;
    end

    // verdicts and drops, each engine picking any of its due numbers
    for (int e = 0; e < EngineCount; e++) begin
      if ($urandom_range(99) < verdict_rate && numbers.size() > 0) begin
        start = $urandom_range(numbers.size() - 1);
        for (int k = 0; k < numbers.size(); k++) begin
          int i;
          i = (start + k) % numbers.size();
          if (!engine_busy[e] && !numbers[i].sent && numbers[i].engine == e &&
              numbers[i].ready_cycle <= cycle) begin
            engine_busy[e] = 1'b1;
            numbers[i].sent = 1'b1;
            numbers[i].skip = ($urandom_range(99) < drop_rate) || numbers[i].verdict.aborted;
            front_store_verdict_valid[e] = 1'b1;
            front_store_verdict_tag[e] = numbers[i].hyp.tag;
            front_store_verdict_dropped[e] = !numbers[i].verdict.aborted && numbers[i].skip;
            front_store_verdict[e] = numbers[i].verdict;
          end
        end
      end
    end

    // stops, sticky until the job retires
    stop_raised = '0;
    for (int j = 0; j < SrchJobSlots; j++) begin
      if (job_state[j] != JOB_FREE && !job_stop[j] && $urandom_range(999) < stop_rate_tenths) begin
        job_stop[j] = 1'b1;
        stop_raised[j] = 1'b1;
        job_left[j] = 0;
        stops++;
      end
    end
  endtask

  // outputs of the cycle, sampled before the rising edge
  task automatic sample_cycle();
    bit take;

    take = store_hit_valid && hit_store_ready;
    if (take) begin
      check_commit();
    end
    if (take && last_take) begin
      back_to_back++;
    end
    last_take = take;

    if (u_dut.head_leave && !u_dut.entry_skip_q[u_dut.head] &&
        stop_raised[u_dut.entry_hyp_q[u_dut.head].job]) begin
      stop_at_present++;
    end
    if (u_dut.out_stopped) begin
      stop_in_out_register++;
    end
    if (!store_front_room) begin
      room_low_cycles++;
    end
    if (!store_front_room && u_dut.out_valid_q) begin
      store_full_with_out++;
    end
    check_busy();

    // state after the edge
    for (int e = 0; e < EngineCount; e++) begin
      if (front_store_verdict_valid[e]) begin
        for (int i = 0; i < numbers.size(); i++) begin
          if (numbers[i].hyp.tag == front_store_verdict_tag[e] && numbers[i].sent) begin
            numbers[i].done = 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < numbers.size(); i++) begin
      if (job_stop[numbers[i].hyp.job]) begin
        numbers[i].stopped = 1'b1;
      end
    end
  endtask

  task automatic run_cycle(input bit assign_allowed);
    @(negedge clk);
    drive_cycle(assign_allowed);
    #1;
    sample_cycle();
    cycle++;
    if (cycle > CycleLimit) begin
      $display("ERROR watchdog: %0d cycles, %0d numbers outstanding", cycle, numbers.size());
      $display("TEST srch.store_%s FAIL", test_name);
      $finish;
    end
  endtask

  function automatic void clear_model();
    numbers.delete();
    for (int j = 0; j < SrchJobSlots; j++) begin
      job_state[j] = JOB_FREE;
      job_left[j]  = 0;
    end
    job_stop = '0;
    assign_job = SrchJobSlots - 1;
    next_tag = '0;
    last_take = 1'b0;
    stop_raised = '0;
  endfunction

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    front_store_assign_valid = 1'b0;
    front_store_verdict_valid = '0;
    hit_store_ready = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (store_hit_valid || store_top_job_busy != '0 || !store_front_room) begin
      fail($sformatf(
           "after reset: hit valid %0b, busy %b, room %0b",
           store_hit_valid,
           store_top_job_busy,
           store_front_room
           ));
    end
  endtask

  // every verdict given, every job retired and the store empty
  task automatic drain();
    numbers_to_assign = 0;
    verdict_rate = 100;
    while (numbers.size() > 0 || job_stop != '0 ||
           job_state[0] != JOB_FREE || job_state[1] != JOB_FREE ||
           job_state[2] != JOB_FREE || job_state[3] != JOB_FREE) begin
      run_cycle(1'b0);
    end
    repeat (4) run_cycle(1'b0);
    if (store_hit_valid || store_top_job_busy != '0 || !store_front_room ||
        u_dut.entry_assigned_q != '0) begin
      fail($sformatf(
           "drained store: hit valid %0b, busy %b, room %0b, entries %b",
           store_hit_valid,
           store_top_job_busy,
           store_front_room,
           u_dut.entry_assigned_q
           ));
    end
  endtask

  task automatic set_rates(input int assign_pct, input int ready_pct, input int verdict_pct,
                           input int stop_tenths, input int drop_pct, input int abort_pct,
                           input int latency, input int long_pct);
    assign_rate      = assign_pct;
    ready_rate       = ready_pct;
    verdict_rate     = verdict_pct;
    stop_rate_tenths = stop_tenths;
    drop_rate        = drop_pct;
    abort_rate       = abort_pct;
    latency_max      = latency;
    long_rate        = long_pct;
  endtask

  task automatic random_traffic(input int count);
    numbers_to_assign = count;
    while (numbers_to_assign > 0) begin
      run_cycle(1'b1);
    end
    drain();
  endtask

  // eight numbers held by a late oldest verdict, then committed one a cycle
  task automatic full_store();
    int first_take;
    int takes;

    set_rates(100, 100, 0, 0, 0, 0, 0, 0);
    numbers_to_assign = VerdictSlots + 4;
    for (int c = 0; c < 3 * VerdictSlots; c++) begin
      run_cycle(1'b1);
    end
    if (numbers.size() != VerdictSlots || store_front_room) begin
      fail($sformatf("full store holds %0d numbers with room %0b", numbers.size(), store_front_room
           ));
    end

    // every verdict but the oldest, newest first
    for (int i = numbers.size() - 1; i >= 1; i--) begin
      @(negedge clk);
      drive_cycle(1'b0);
      front_store_verdict_valid = '0;
      front_store_verdict_valid[0] = 1'b1;
      front_store_verdict_tag[0] = numbers[i].hyp.tag;
      front_store_verdict_dropped[0] = 1'b0;
      numbers[i].verdict.aborted = 1'b0;
      front_store_verdict[0] = numbers[i].verdict;
      numbers[i].sent = 1'b1;
      #1;
      sample_cycle();
      cycle++;
    end
    repeat (4) run_cycle(1'b0);
    if (committed != 0 || store_front_room) begin
      fail($sformatf(
           "%0d numbers committed before the oldest verdict, room %0b", committed, store_front_room
           ));
    end

    // the oldest, committed in the next cycle, then one commit a cycle with the hit logic ready
    @(negedge clk);
    drive_cycle(1'b0);
    front_store_verdict_valid = '0;
    front_store_verdict_valid[0] = 1'b1;
    front_store_verdict_tag[0] = numbers[0].hyp.tag;
    front_store_verdict_dropped[0] = 1'b0;
    numbers[0].verdict.aborted = 1'b0;
    front_store_verdict[0] = numbers[0].verdict;
    numbers[0].sent = 1'b1;
    #1;
    sample_cycle();
    cycle++;
    first_take = -1;
    takes = 0;
    for (int c = 0; c < 2 * VerdictSlots; c++) begin
      run_cycle(1'b0);
      if (store_hit_valid && hit_store_ready) begin
        if (first_take < 0) begin
          first_take = c;
        end
        takes++;
      end
    end
    if (first_take != 0 || committed != VerdictSlots) begin
      fail($sformatf(
           "first commit %0d cycles after the oldest verdict, %0d committed",
           first_take + 1,
           committed
           ));
    end
    if (back_to_back < VerdictSlots - 1) begin
      fail($sformatf("%0d back-to-back commits of %0d", back_to_back, VerdictSlots));
    end
    drain();

    // full store with slow verdicts and a slow hit logic
    set_rates(90, 30, 50, 2, 10, 5, 60, 10);
    random_traffic(1500);
    if (room_low_cycles == 0 || store_full_with_out == 0) begin
      fail($sformatf(
           "store never full (%0d cycles without room, %0d with the output held)",
           room_low_cycles,
           store_full_with_out
           ));
    end
  endtask

  task automatic reset_traffic();
    for (int r = 0; r < 4; r++) begin
      set_rates(80, 60, 40, 5, 15, 10, 30, 5);
      numbers_to_assign = 400;
      repeat ($urandom_range(400, 50)) run_cycle(1'b1);
      reset_dut();
    end
    random_traffic(300);
  endtask


  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle                       = 0;
    errors                      = 0;
    committed                   = 0;
    removed                     = 0;
    stops                       = 0;
    room_low_cycles             = 0;
    store_full_with_out         = 0;
    stop_at_present             = 0;
    stop_in_out_register        = 0;
    stopped_discards            = 0;
    back_to_back                = 0;
    rst_n                       = 1'b0;
    front_store_verdict_tag     = '0;
    front_store_verdict         = '0;
    front_store_verdict_dropped = '0;
    front_store_assign_hyp      = '0;
    reset_dut();

    case (test_name)
      "random": begin
        set_rates(70, 70, 40, 3, 15, 10, 40, 5);
        random_traffic(4000);
      end
      "stop": begin
        set_rates(80, 40, 40, 25, 10, 5, 30, 5);
        random_traffic(4000);
        if (stop_at_present == 0 || stop_in_out_register == 0 || stopped_discards == 0) begin
          fail($sformatf(
               "stop cases not reached: %0d at presentation, %0d in the output %s",
               stop_at_present,
               stop_in_out_register,
               $sformatf(
                   "register, %0d discarded", stopped_discards
               )
               ));
        end
      end
      "full":  full_store();
      "reset": reset_traffic();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (committed == 0 || stops == 0 && test_name != "full") begin
      fail($sformatf("%0d commits and %0d stops", committed, stops));
    end
    $display("srch.store_%s: %0d numbers left the store, %0d committed, %0d stops, %0d %s",
             test_name, removed, committed, stops, stopped_discards,
             $sformatf("stopped numbers discarded, %0d cycles without room", room_low_cycles));
    $display("srch.store_%s: %0d stops at presentation, %0d in the output register, %0d errors",
             test_name, stop_at_present, stop_in_out_register, errors);
    $display("TEST srch.store_%s %s", test_name, (errors == 0) ? "PASS" : "FAIL");
    $finish;
  end

endmodule
