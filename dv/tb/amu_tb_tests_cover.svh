  // SETUP QUEUE FULL
  // Two arrivals wait in the ingress FIFO behind a full request table while
  // ten setups of other barriers are written. The queue fills, the ninth and
  // tenth writes push the oldest out early, and the rest apply together once
  // the arrivals pass E2. The setups name other barriers than the arrivals,
  // so the early ones change no answer.
  task automatic test_setup_queue_full();
    need_sync();
    start();
    bar_setup(3, 1'b1, 2);

    // table full of misses on a slow home
    cfg.grant_latency_min = 3000;
    cfg.grant_latency_max = 3000;
    for (int i = 0; i < int'(cfg.entries); i++) send(random_op(fresh_line(), 50));
    wait_cycles(40);

    send(arrive(3));
    send(arrive(3));
    wait_cycles(20);
    for (int b = 10; b < 20; b++) bar_setup(b, 1'b1, 1 + b % 4);

    cfg.grant_latency_min = 60;
    cfg.grant_latency_max = 60;
    wait_quiet();
    bar_check(3, "barrier 3 after its arrivals waited behind a full table");
    for (int b = 10; b < 20; b++) bar_check(b, $sformatf("barrier %0d after a queued setup", b));
    sync_summary();
    finish();
  endtask
