  // cases from the dispatcher pipeline model (dv/murphi/disp_pipeline.m)

  // Banks 1 and 2 keep class-3 backlogs for output module 0 on the two CMs in
  // service, so the matching in stage D writes crosspoint bank (IM, OM 0) on
  // both links in every slot. A free class-0 cell of bank 0 for the same output
  // module has credit for one cell only (class-0 cap 0), so the correction drops
  // its request on both links in every slot, and its wait count clears each
  // time because no confirmed request is left.
  task automatic test_model_hits();
    int free_q;
    int bound;
    int wait_seen;
    int arrived;
    int granted_at;
    reset_dut();
    cm_class_cap[0+:CAP_W] = 0;
    for (int j = 2; j < CENTERS; j++) enable_req[j] = 1'b0;
    free_q = uc(1, 0);
    bound  = 2 * dut.URGENT_SLOTS + 20;
    run(4);
    for (int i = 0; i < 400; i++) begin
      offer(1, uc(2, CLASSES - 1));
      offer(2, uc(3, CLASSES - 1));
    end
    run(60);
    offer(0, free_q);
    run(2 * bound);
    wait_seen = max_wait[0][free_q];
    drain(3000);
    foreach (cells[id]) begin
      if (cells[id].bank == 0 && cells[id].queue == free_q) begin
        arrived = cells[id].enq_cycle;
        granted_at = cells[id].grant_cycle;
      end
    end
    check("model_hits", wait_seen <= bound, $sformatf(
          "free class-0 cell of bank 0 queue %0d with one credit, in at cycle %0d, granted at cycle %0d, waited %0d cycles beside two bulk flows, at most %0d allowed",
          free_q, arrived, granted_at, wait_seen, bound));
  endtask

  // Bank 0 keeps a pinned class-0 backlog on CM 0 and has two free class-0
  // queues, for port 1 and for a port of output module 1, which the round
  // robin offers in turn. Bank 2 has parked the location of port 1 at its
  // summed cap on CM 2, so that queue has credit for one cell on CMs 0 and 1,
  // which the matching in stage D writes in every slot (bank 0 on CM 0 and a
  // class-3 backlog of bank 1 on CM 1), and each of its offers is dropped.
  // Those slots clear the wait count of the class, so the other free queue,
  // which has credit and loses its bank to the pinned backlog whenever it is
  // offered, never turns urgent. With +control the queue for port 1 is left
  // out and the other one must turn urgent.
  task automatic test_model_count();
    int pin_q;
    int full_q;
    int free_q;
    int bulk;
    int bound;
    int wait_seen;
    bit control;
    reset_dut();
    control = $test$plusargs("control");
    pin_q = uc(0, 0);
    full_q = uc(1, 0);
    free_q = uc(MOD_PORTS + 1, 0);
    bulk = uc(2, CLASSES - 1);
    bound = 2 * dut.URGENT_SLOTS + 20;

    // location of port 1 at its summed cap on CM 2
    for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 2;
    om_stop[2][0] = 1'b1;
    run(12);
    for (int i = 0; i <= cap_of(cm_loc_cap); i++) offer(2, full_q);
    run(4 * CM_CLASS_SHARE + 30);

    // bulk of bank 1 on CM 1
    for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 1;
    run(12);
    for (int i = 0; i < 20; i++) offer(1, bulk);
    run(40);

    // backlog of bank 0 on CM 0, held while CM 0 sends nothing
    for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 0;
    svc_percent[0] = 0;
    run(12);
    for (int i = 0; i < 30; i++) offer(0, pin_q);
    run(60);

    // both flows at line rate, then the two free cells
    enable_req[1] = 1'b1;
    svc_percent[0] = 100;
    for (int i = 0; i < 400; i++) begin
      if (i == 10 && !control) offer(0, full_q);
      if (i == 11) offer(0, free_q);
      offer(0, pin_q);
      offer(1, bulk);
    end
    run(2 * bound + 80);
    wait_seen = max_wait[0][free_q];
    check("model_count", wait_seen <= bound, $sformatf(
          "free class-0 queue %0d of bank 0 with credit waited %0d cycles beside a pinned backlog, pinned on CM %0d, with queue %0d %s, at most %0d allowed",
          free_q, wait_seen, pinned[0][pin_q], full_q, control ? "left out" : "offered in turn", bound));
    om_stop[2][0] = 1'b0;
    for (int j = 0; j < CENTERS; j++) enable_req[j] = 1'b1;
    drain(4000);
  endtask

// The case of model_hits with two free class-0 cells in bank 0, for ports 1
// and 2 of output module 0, which the bank offers in turn. Both must be
// granted within the bound, and the bulk backlogs may lose no more link
// slots than the two class-0 grants and one slot each.
task automatic test_model_pair();
  int first_q;
  int second_q;
  int bound;
  int bulk_before;
  int bulk_grants;
  int slots;
  reset_dut();
  cm_class_cap[0+:CAP_W] = 0;
  for (int j = 2; j < CENTERS; j++) enable_req[j] = 1'b0;
  first_q = uc(1, 0);
  second_q = uc(2, 0);
  bound = 2 * dut.URGENT_SLOTS + 20;
  slots = bound / 2;
  run(4);
  for (int i = 0; i < 400; i++) begin
    offer(1, uc(2, CLASSES - 1));
    offer(2, uc(3, CLASSES - 1));
  end
  run(60);
  bulk_before = grant_count[1][uc(2, CLASSES-1)] + grant_count[2][uc(3, CLASSES-1)];
  offer(0, first_q);
  offer(0, second_q);
  run(2 * slots);
  bulk_grants = grant_count[1][uc(2, CLASSES-1)] + grant_count[2][uc(3, CLASSES-1)] - bulk_before;
  check("model_pair",
        grant_count[0][first_q] == 1 && grant_count[0][second_q] == 1
          && max_wait[0][first_q] <= bound && max_wait[0][second_q] <= bound
          && bulk_grants >= 2 * slots - 4,
        $sformatf(
        "free class-0 queues %0d and %0d of bank 0 waited %0d and %0d cycles, at most %0d allowed, bulk grants %0d in %0d slots of two links, at least %0d",
        first_q,
        second_q,
        max_wait[0][first_q],
        max_wait[0][second_q],
        bound,
        bulk_grants,
        slots,
        2 * slots - 4
        ));
  drain(3000);
endtask

  // A class-0 queue of bank 0 keeps cells parked in CM 1, which is then taken
  // out of service, while it still has cells to send. Another class-0 queue
  // of the bank must be granted within the bound, whatever the turn holds.
  task automatic test_model_fenced();
    int parked_q;
    int free_q;
    int bound;
    reset_dut();
    parked_q = uc(1, 0);
    free_q = uc(3, 0);
    bound = 2 * dut.URGENT_SLOTS + 20;
    for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 1;
    om_stop[1][0] = 1'b1;
    run(12);
    for (int i = 0; i < 3; i++) offer(0, parked_q);
    run(40);
    enable_req = '1;
    enable_req[1] = 1'b0;
    run(12);
    for (int i = 0; i < 4; i++) offer(0, parked_q);
    run(4 * dut.URGENT_SLOTS);
    offer(0, free_q);
    run(2 * bound);
    check("model_fenced", grant_count[0][free_q] == 1 && max_wait[0][free_q] <= bound, $sformatf(
          "class-0 queue %0d of bank 0 waited %0d cycles beside queue %0d parked on a CM out of service, at most %0d allowed",
          free_q, max_wait[0][free_q], parked_q, bound));
    om_stop[1][0] = 1'b0;
    enable_req = '1;
    drain(3000);
  endtask
