module clm_mgmt_tb;
  import clm_pkg::*;

  bit large_done;
  bit small_done;
  int large_errors;
  int small_errors;

  clm_mgmt_bench #(
      .NUM_HOSTS   (LARGE_HOSTS),
      .NUM_PORTS   (LARGE_PORTS),
      .DEV_AW      (LARGE_DEV_AW),
      .FMAP_ENTRIES(LARGE_FMAP_ENTRIES),
      .OWN_ENTRIES (LARGE_OWN_ENTRIES),
      .SEED        (11),
      .EARLY_RETIRE(1'b1),
      .NAME        ("large")
  ) u_large (
      .o_done  (large_done),
      .o_errors(large_errors)
  );

  clm_mgmt_bench #(
      .NUM_HOSTS   (SMALL_HOSTS),
      .NUM_PORTS   (SMALL_PORTS),
      .DEV_AW      (SMALL_DEV_AW),
      .FMAP_ENTRIES(SMALL_FMAP_ENTRIES),
      .OWN_ENTRIES (SMALL_OWN_ENTRIES),
      .SEED        (23),
      .EARLY_RETIRE(1'b0),
      .NAME        ("small")
  ) u_small (
      .o_done  (small_done),
      .o_errors(small_errors)
  );

  initial begin
    wait (large_done && small_done);
    if ((large_errors + small_errors) != 0) begin
      $fatal(1, "clm_mgmt_tb: %0d errors", large_errors + small_errors);
    end
    $display("PASS clm_mgmt_tb");
    $finish;
  end

endmodule
