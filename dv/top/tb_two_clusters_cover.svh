// Cover points of the test plan on the two-cluster bench

  // AtomicCompare of one cluster failed on a PTE that changed under it
  int unsigned cover_atomic_fail_prev [Clusters];
  bit          cover_atomic_fail_seen;

  always @(posedge clk) begin
    #1;
    cover_atomic_fail_seen = 0;
    if (loop_on)
      for (int k = 0; k < Clusters; k++) begin
        if (envs[k].axi.atomic_fail > cover_atomic_fail_prev[k]) cover_atomic_fail_seen = 1;
        cover_atomic_fail_prev[k] = envs[k].axi.atomic_fail;
      end
  end

  c_atomic_compare_failed_two : cover property (@(posedge clk) cover_atomic_fail_seen);
