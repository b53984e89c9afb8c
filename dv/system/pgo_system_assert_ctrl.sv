// Assertion control for the error-injection tests of the system testbench

module pgo_system_assert_ctrl;

  // The bogus-token test drives a token that underflows a counter on purpose, which the
  // epoch properties' counts of outstanding accesses also see
  logic underflow_allowed;

  initial underflow_allowed = 1'b0;

  always @(underflow_allowed) begin
    if (underflow_allowed) begin
      $assertoff(0, pgo_tb_ring.g_node[0].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $assertoff(0, pgo_tb_ring.g_node[0].u_mmu.u_epoch.u_epoch_props);
      $assertoff(0, pgo_tb_ring.g_node[1].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $assertoff(0, pgo_tb_ring.g_node[1].u_mmu.u_epoch.u_epoch_props);
      $assertoff(0, pgo_tb_ring.g_node[2].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $assertoff(0, pgo_tb_ring.g_node[2].u_mmu.u_epoch.u_epoch_props);
      $assertoff(0, pgo_tb_ring.g_node[3].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $assertoff(0, pgo_tb_ring.g_node[3].u_mmu.u_epoch.u_epoch_props);
    end else begin
      $asserton(0, pgo_tb_ring.g_node[0].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $asserton(0, pgo_tb_ring.g_node[0].u_mmu.u_epoch.u_epoch_props);
      $asserton(0, pgo_tb_ring.g_node[1].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $asserton(0, pgo_tb_ring.g_node[1].u_mmu.u_epoch.u_epoch_props);
      $asserton(0, pgo_tb_ring.g_node[2].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $asserton(0, pgo_tb_ring.g_node[2].u_mmu.u_epoch.u_epoch_props);
      $asserton(0, pgo_tb_ring.g_node[3].u_mmu.u_epoch.u_epoch_checker.no_token_dropped);
      $asserton(0, pgo_tb_ring.g_node[3].u_mmu.u_epoch.u_epoch_props);
    end
  end

endmodule

bind pgo_tb_ring pgo_system_assert_ctrl u_system_assert_ctrl ();
