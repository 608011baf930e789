// Acquire hold testbench

module tb_acq_hold;

  localparam int N = 16;
  localparam int IDX_W = $clog2(N);
  localparam int PAYLOAD_W = 12;

  // Registered pick plus the cycle in which the held acquire is sent
  localparam int LAT_DELAY = 2;

  logic clk = 0;
  logic rst_n;

  always #5 clk = ~clk;

  logic [N-1:0] want_vec;
  logic [N-1:0] req_vec;
  logic pick_valid;
  logic [IDX_W-1:0] pick_idx;
  logic [PAYLOAD_W-1:0] pick_payload;
  logic pick_latency;
  logic pick_ready;
  logic m_valid;
  logic m_ready;
  logic [IDX_W-1:0] m_idx;
  logic [PAYLOAD_W-1:0] m_payload;
  logic m_latency;

  tcb_acq_hold #(
      .NUM(N),
      .PAYLOAD_W(PAYLOAD_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .want_vec(want_vec),
      .req_vec(req_vec),
      .pick_valid(pick_valid),
      .pick_idx(pick_idx),
      .pick_payload(pick_payload),
      .pick_latency(pick_latency),
      .pick_ready(pick_ready),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_idx(m_idx),
      .m_payload(m_payload),
      .m_latency(m_latency)
  );

  // Tracker stand-in: class, payload and wait of every tracker
  bit want[N];
  bit lat[N];
  logic [PAYLOAD_W-1:0] payload[N];
  int raised_at[N];
  int ahead_at_raise[N];
  int free_at[N];
  int bulk_sent[N];

  // Arbiter stand-in: pick from registers, latency first by age, then bulk round robin
  bit arb_valid;
  int arb_idx;
  int lat_queue[$];
  int bulk_last;

  // Reference model of the hold register
  bit model_valid;
  int model_idx;
  bit model_lat;
  logic [PAYLOAD_W-1:0] model_payload;

  // Values of the current cycle from the model
  bit [N-1:0] exp_req;
  bit exp_m_valid;
  bit exp_load;
  bit exp_displace;

  // Fabric stand-in: acceptance rate per class
  int lat_ready_permille;
  int bulk_ready_permille;

  // Stimulus controls
  int raise_permille;
  int lat_permille;
  int lat_cap;
  int drop_permille;
  int stale_permille;
  bit gen_on;
  bit bound_on;
  int bound_start;

  // Results
  int passed;
  int failed;
  int cycle;
  int lat_fired;
  int bulk_fired;
  int displaced;
  int bound_checked;
  int bound_worst;
  int lat_worst;
  int fired_in_window;

  function automatic bit coin(int permille);
    return $urandom_range(999, 0) < permille;
  endfunction

  bit stop_on_fail = $test$plusargs("stop_on_fail");

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("acq_hold: FAIL cycle %0d: %s", cycle, what);
      if (stop_on_fail) $fatal(1, "acq_hold: stopped at the first failed check");
    end
  endfunction

  function automatic int lat_pending();
    int n;
    n = 0;
    for (int i = 0; i < N; i++) if (want[i] && lat[i]) n++;
    return n;
  endfunction

  function automatic void raise(int idx, bit latency);
    want[idx] = 1;
    lat[idx] = latency;
    payload[idx] = PAYLOAD_W'($urandom);
    raised_at[idx] = cycle + 1;
    ahead_at_raise[idx] = lat_pending() - 1;
  endfunction

  function automatic void tracker_reset();
    for (int i = 0; i < N; i++) begin
      want[i] = 0;
      lat[i] = 0;
      payload[i] = '0;
      raised_at[i] = -1;
      free_at[i] = 0;
    end
    arb_valid = 0;
    arb_idx   = 0;
    lat_queue.delete();
    bulk_last = N - 1;
    model_valid = 0;
    model_idx = 0;
    model_lat = 0;
    model_payload = '0;
  endfunction

  // Drive the tracker and arbiter side of one cycle, then compute what the model expects
  function automatic void drive_cycle();
    bit pick_live;

    for (int i = 0; i < N; i++) want_vec[i] = want[i];
    pick_valid = arb_valid;
    pick_idx = IDX_W'(arb_idx);
    pick_payload = payload[arb_idx];
    pick_latency = lat[arb_idx];

    for (int i = 0; i < N; i++) exp_req[i] = want[i] && !(model_valid && model_idx == i);
    exp_m_valid = model_valid && want[model_idx];
    m_ready = exp_m_valid && coin(model_lat ? lat_ready_permille : bulk_ready_permille);

    pick_live = arb_valid && exp_req[arb_idx];
    exp_displace = exp_m_valid && !m_ready && !model_lat && pick_live && lat[arb_idx];
    exp_load = !exp_m_valid || m_ready || exp_displace;
  endfunction

  // Compare the outputs of one cycle with the model, before the clock edge
  function automatic void check_cycle();
    check(req_vec == exp_req, $sformatf("requests %b, expected %b", req_vec, exp_req));
    check(m_valid == exp_m_valid, $sformatf("acquire valid %0d, expected %0d", m_valid, exp_m_valid
          ));
    if (exp_m_valid) begin
      check(m_idx == IDX_W'(model_idx) && m_payload == model_payload && m_latency == model_lat,
            $sformatf(
            "acquire %0d/%03x/%0d, expected %0d/%03x/%0d",
            m_idx,
            m_payload,
            m_latency,
            model_idx,
            model_payload,
            model_lat
            ));
    end
    check(pick_ready == exp_load, $sformatf("pick ready %0d, expected %0d", pick_ready, exp_load));
  endfunction

  // Update the model and the stand-ins at the clock edge
  function automatic void update_cycle();
    int taken;
    bit fired;

    fired = exp_m_valid && m_ready;
    taken = (exp_load && arb_valid) ? arb_idx : -1;
    if (exp_displace) displaced++;

    // Send: the tracker stops wanting, and a latency wait ends
    if (fired) begin
      if (model_lat) begin
        int waited;
        lat_fired++;
        waited = cycle - raised_at[model_idx];
        if (waited > lat_worst) lat_worst = waited;
        if (bound_on && raised_at[model_idx] >= bound_start) begin
          bound_checked++;
          if (waited > bound_worst) bound_worst = waited;
          check(waited <= LAT_DELAY + ahead_at_raise[model_idx], $sformatf(
                "latency tracker %0d waited %0d cycles with %0d ahead",
                model_idx,
                waited,
                ahead_at_raise[model_idx]
                ));
        end
      end else begin
        bulk_fired++;
        bulk_sent[model_idx]++;
      end
      fired_in_window++;
      want[model_idx] = 0;
      free_at[model_idx] = cycle + $urandom_range(6, 1);
    end

    // Capture the pick
    if (exp_load) begin
      model_valid = arb_valid && exp_req[arb_idx];
      model_idx = arb_idx;
      model_lat = lat[arb_idx];
      model_payload = payload[arb_idx];
    end

    // Register the next pick from this cycle's requests, leaving out the taken one
    for (int k = lat_queue.size() - 1; k >= 0; k--) begin
      int i;
      i = lat_queue[k];
      if (!exp_req[i] || !lat[i] || i == taken) lat_queue.delete(k);
    end
    for (int i = 0; i < N; i++) begin
      bit queued;
      queued = 0;
      foreach (lat_queue[k]) if (lat_queue[k] == i) queued = 1;
      if (exp_req[i] && lat[i] && i != taken && !queued) lat_queue.push_back(i);
    end
    arb_valid = 0;
    if (lat_queue.size() != 0) begin
      arb_valid = 1;
      arb_idx   = lat_queue[0];
    end else begin
      for (int n = 1; n <= N; n++) begin
        int i;
        i = (bulk_last + n) % N;
        if (!arb_valid && exp_req[i] && !lat[i] && i != taken) begin
          arb_valid = 1;
          arb_idx   = i;
        end
      end
      if (arb_valid) bulk_last = arb_idx;
    end

    // Keep a stale pick now and then: its tracker stops wanting before the pick arrives
    if (arb_valid && coin(stale_permille) && !(model_valid && model_idx == arb_idx)) begin
      want[arb_idx] = 0;
      free_at[arb_idx] = cycle + 2;
    end

    // Raise new requests and drop some waiting ones
    if (gen_on) begin
      for (int i = 0; i < N; i++) begin
        if (!want[i] && free_at[i] <= cycle && coin(raise_permille)) begin
          raise(i, coin(lat_permille) && lat_pending() < lat_cap);
        end else if (want[i] && coin(drop_permille)) begin
          want[i] = 0;
          free_at[i] = cycle + 1;
        end
      end
    end
  endfunction

  always begin
    @(negedge clk);
    #1;
    drive_cycle();
    #1;
    if (rst_n) check_cycle();
    @(posedge clk);
    if (!rst_n) tracker_reset();
    else update_cycle();
    cycle++;
  end

  // Return in mid-cycle, after the cycle's drive and check, so that a change is seen next cycle
  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
    #3;
  endtask

  task automatic do_reset();
    rst_n = 0;
    step(2);
    rst_n = 1;
  endtask

  // Check the wait bound from here on. Requests raised earlier may have met
  // refusals of latency acquires, so they are left out.
  task automatic start_bound();
    bound_on = 1;
    bound_start = cycle + 1;
  endtask

  task automatic quiesce();
    gen_on = 0;
    lat_ready_permille = 1000;
    bulk_ready_permille = 1000;
    step(3 * N);
    check(m_valid == 0 && req_vec == '0, "requests left after the drain");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    lat_fired = 0;
    bulk_fired = 0;
    displaced = 0;
    bound_checked = 0;
    bound_worst = 0;
    lat_worst = 0;
    gen_on = 0;
    bound_on = 0;
    raise_permille = 0;
    lat_permille = 0;
    lat_cap = 4;
    drop_permille = 0;
    stale_permille = 0;
    lat_ready_permille = 1000;
    bulk_ready_permille = 1000;
    for (int i = 0; i < N; i++) bulk_sent[i] = 0;
    tracker_reset();
    do_reset();

    // Check that a refused bulk acquire gives way to a latency pick and is sent later
    $display("acq_hold: refused bulk acquire and one latency pick");
    bulk_ready_permille = 0;
    raise(3, 0);
    step(4);
    check(m_valid && m_idx == 3 && !m_latency, "bulk acquire of tracker 3 not held");
    raise(9, 1);
    step(2);
    check(pick_valid && pick_idx == 9 && pick_ready, "latency pick of tracker 9 not taken");
    check(m_valid && m_idx == 3 && !m_ready, "bulk acquire of tracker 3 not refused");
    step(1);
    check(m_valid && m_idx == 9 && m_latency, "latency acquire of tracker 9 not held");
    check(req_vec[3] && !req_vec[9], "tracker 3 not shown to the arbiter again");
    step(1);
    check(!want[9] && lat_fired == 1, "latency acquire of tracker 9 not sent");
    step(1);
    check(m_valid && m_idx == 3 && !m_latency, "bulk acquire of tracker 3 not held again");
    bulk_ready_permille = 1000;
    step(2);
    check(!want[3] && bulk_fired == 1, "bulk acquire of tracker 3 not sent");
    quiesce();

    // Check that a refused latency acquire is never displaced
    $display("acq_hold: refused latency acquire keeps the hold");
    lat_ready_permille = 0;
    raise(5, 1);
    step(4);
    raise(6, 1);
    raise(7, 0);
    step(6);
    check(m_valid && m_idx == 5 && m_latency, "latency acquire of tracker 5 displaced");
    lat_ready_permille = 1000;
    step(8);
    check(!want[5] && !want[6] && !want[7], "acquires left after the latency queue opened");
    quiesce();

    // Measure full-rate sends with bulk requests only
    $display("acq_hold: bulk throughput");
    gen_on = 1;
    raise_permille = 1000;
    lat_permille = 0;
    fired_in_window = 0;
    step(1000);
    $display("acq_hold: %0d bulk acquires sent in 1000 cycles", fired_in_window);
    check(fired_in_window >= 990, $sformatf("bulk throughput %0d in 1000 cycles", fired_in_window));
    quiesce();

    // Run latency acquires against a bulk queue that stays full and check the wait bound
    $display("acq_hold: latency under a full bulk queue");
    gen_on = 1;
    start_bound();
    raise_permille = 200;
    lat_permille = 300;
    lat_cap = 4;
    drop_permille = 50;
    bulk_ready_permille = 0;
    for (int i = 0; i < N; i++) bulk_sent[i] = 0;
    step(5000);
    bound_on = 0;
    $display("acq_hold: %0d latency acquires sent, %0d displacements, worst wait %0d", lat_fired,
             displaced, bound_worst);
    check(bound_checked > 300, $sformatf("%0d latency waits checked", bound_checked));
    check(displaced > 100, $sformatf("%0d displacements", displaced));
    begin
      int sent;
      sent = 0;
      for (int i = 0; i < N; i++) sent += bulk_sent[i];
      check(sent == 0, "bulk acquire sent while the bulk queue was full");
    end

    // Let the bulk acquires through once the queue drains
    gen_on = 0;
    drop_permille = 0;
    bulk_ready_permille = 1000;
    step(3 * N);
    check(req_vec == '0 && !m_valid, "displaced bulk acquires not sent after the queue drained");

    // Run random traffic with refusals of both classes, stale picks and drops, with resets
    $display("acq_hold: random traffic");
    for (int round = 0; round < 8; round++) begin
      gen_on = 1;
      if (round % 4 == 0) start_bound();
      raise_permille = $urandom_range(500, 20);
      lat_permille = $urandom_range(600, 0);
      lat_cap = 4;
      drop_permille = (round % 2) ? 10 : 0;
      stale_permille = (round % 2) ? 0 : 30;
      lat_ready_permille = bound_on ? 1000 : $urandom_range(1000, 100);
      bulk_ready_permille = $urandom_range(1000, 0);
      step(3000);
      if (round % 3 == 2) begin
        do_reset();
      end
      bound_on = 0;
      $display("acq_hold: round %0d done, %0d passed, %0d failed", round, passed, failed);
    end
    stale_permille = 0;
    drop_permille  = 0;
    quiesce();

    $display("acq_hold: %0d cycles, %0d latency and %0d bulk acquires sent, %0d displacements",
             cycle, lat_fired, bulk_fired, displaced);
    $display("acq_hold: %0d latency waits checked against the bound, worst %0d cycles",
             bound_checked, bound_worst);
    $display("acq_hold: worst latency wait with refused latency acquires %0d cycles", lat_worst);
    $display("acq_hold: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("acq_hold: watchdog expired");
    $display("acq_hold: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1);
  end

endmodule
