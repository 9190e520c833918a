  // ONE-EDGE RESET
  // The specification sets no minimum reset length, so RST_N is held low at exactly one rising
  // edge, at points spread over an undisturbed run of the same job. Every point is followed by a
  // register read, a job posted at once and checked against the model, and a small job.
  localparam int unsigned EdgePoints = 10;

  function automatic kt_tb_job edge_job(input bit adaptive, input int unsigned layers);
    kt_tb_job j = new_job(32, layers, 2);
    if (adaptive) j.set_mode(1, 4, 1, 0, 16'h0800, 0);
    return j;
  endfunction

  task automatic test_reset_edge();
    kt_tb_job j;
    addr_t base = 40'h00_00A0_0000;
    longint unsigned start, length, at;
    int unsigned layer_counts[2] = '{8, 16};
    set_memory(50, 50, 10, 1);
    configure(base, 8, 65536);
    if (!caps[2]) begin
      fail("adaptive mode not built");
      return;
    end

    for (int mode = 0; mode < 2; mode++)
      foreach (layer_counts[l]) begin
        // length of an undisturbed run
        j = edge_job(mode == 1, layer_counts[l]);
        submit(j);
        start = cycle;
        doorbell();
        arm_watchdog(0);
        close_batch();
        length = j.finish - start;
        $display("[tb] %s job of %0d layers runs %0d cycles", mode ? "adaptive" : "exact",
                 layer_counts[l], length);

        for (int point = 1; point <= EdgePoints; point++) begin
          j = edge_job(mode == 1, layer_counts[l]);
          submit(j);
          start = cycle;
          doorbell();
          arm_watchdog(0);
          at = start + length * longint'(point) / longint'(EdgePoints + 1);
          while (cycle < at && j.finish == 0) @(posedge clk);
          if (j.finish != 0) begin
            fail($sformatf("job %0h ended before its reset point at cycle %0d", j.job_id, at - start));
            return;
          end
          reset_in_traffic($sformatf("at one edge, %0d of %0d cycles into a %s job of %0d layers",
                                     cycle - start, length, mode ? "adaptive" : "exact", layer_counts[l]), 1);

          // the same job posted at once, then a small one
          base += 40'h1000;
          configure(base, 8, 65536);
          submit(edge_job(mode == 1, layer_counts[l]));
          submit(healthy_job());
          doorbell();
          arm_watchdog(0);
          close_batch();
        end
      end
  endtask

  initial begin
    enter_test_process();
    if (test_is("top_reset_edge")) test_reset_edge();
    leave_test_process();
  end
