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
