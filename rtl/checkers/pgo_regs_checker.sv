// Assertions on the APB completer and the command handshakes

module pgo_regs_checker
  import pgo_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W-1:0] apb_prdata_o,
    input logic                  apb_pready_o,
    input logic                  apb_pslverr_o,
    input logic                  regs_own_flush_o,
    input logic                  regs_sdn_bump_valid_o,
    input logic                  sdn_regs_bump_ready_i,
    input logic [ ENCLAVE_W-1:0] regs_sdn_bump_enclave_o,
    input logic                  regs_sdn_shootdown_valid_o,
    input logic [  ENCLAVES-1:0] epoch_regs_parked_i,
    input logic [ ENCLAVE_W-1:0] epoch_select_q,
    input logic                  irq_o
);

  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_VALUE = 12'h028;
  localparam int unsigned EPOCH_VALUE_PARKED = 24;

  logic access;

  assign access = apb_psel_i && apb_penable_i;

  reset_quiet :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !apb_pready_o && !regs_sdn_bump_valid_o && !regs_sdn_shootdown_valid_o &&
      !regs_own_flush_o && !irq_o);

  // Requester side of APB
  penable_with_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i);

  setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && !apb_penable_i |=> access);

  access_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !apb_pready_o |=> access && $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ) && $stable(
      apb_pwdata_i
  ));

  // Completer side
  pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pready_o |-> access);

  pslverr_with_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pslverr_o |-> apb_pready_o);

  // Commands
  bump_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_sdn_bump_valid_o && !sdn_regs_bump_ready_i |=> regs_sdn_bump_valid_o
      && $stable(
      regs_sdn_bump_enclave_o
  ));

  bump_completes_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_sdn_bump_valid_o |-> (apb_pready_o == sdn_regs_bump_ready_i));

  // A parked bump never holds the write that it serves
  parked_bump_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_sdn_bump_valid_o && epoch_regs_parked_i[regs_sdn_bump_enclave_o] |-> apb_pready_o);

  // Reads answer in their first access cycle with the parked bit of the setup cycle
  logic parked_selected;

  assign parked_selected = epoch_regs_parked_i[epoch_select_q];

  parked_bit_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pready_o && !apb_pwrite_i && (apb_paddr_i == ADDR_EPOCH_VALUE)
      |-> apb_prdata_o[EPOCH_VALUE_PARKED] == $past(
      parked_selected
  ));

  shootdown_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_sdn_shootdown_valid_o |-> apb_pready_o);

  flush_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_own_flush_o |-> apb_pready_o && apb_pwrite_i && !apb_pslverr_o);

endmodule

bind pgo_regs pgo_regs_checker u_regs_checker (.*);
