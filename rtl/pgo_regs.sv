// Context CSR copies and the APB4 monitor registers
//
// The core writes its translation CSRs through a valid-only port and we keep legal copies,
// dropping a satp or vsatp write whose MODE we do not support. The APB completer
// decodes in the setup phase and answers in the first access cycle, except EPOCH_BUMP,
// which holds PREADY low until the bump takes effect or is parked. Interrupt sources are
// edge-captured into IRQ_STATUS and ERROR, and irq_o is registered.

module pgo_regs
  import pgo_pkg::*;
#(
    parameter int unsigned RING_NODES = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NODE_W-1:0] node_id_i,

    // Context CSRs
    input  logic                       core_csr_valid_i,
    input  csr_write_t                 core_csr_write_i,
    output logic       [ENCLAVE_W-1:0] core_enclave_o,
    output csr_state_t                 regs_tlb_csr_o,

    // APB4 completer
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,

    // Ownership configuration
    output own_config_t regs_own_config_o,
    output logic        regs_own_flush_o,

    // Monitor commands
    output logic                           regs_sdn_bump_valid_o,
    input  logic                           sdn_regs_bump_ready_i,
    output logic           [ENCLAVE_W-1:0] regs_sdn_bump_enclave_o,
    output logic                           regs_sdn_shootdown_valid_o,
    output shootdown_cmd_t                 regs_sdn_shootdown_o,
    input  logic                           sdn_regs_shootdown_accept_i,
    input  sd_status_t                     sdn_regs_status_i,
    output logic           [         31:0] regs_sdn_timeout_o,

    // Epoch read-back
    output logic            [ENCLAVE_W-1:0] regs_epoch_enclave_o,
    input  epoch_readback_t                 epoch_regs_readback_i,
    input  logic                            epoch_regs_underflow_i,
    input  logic            [ ENCLAVES-1:0] epoch_regs_parked_i,

    // Violation log
    output log_config_t regs_fault_config_o,
    input  log_status_t fault_regs_status_i,

    output logic irq_o
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_NODE = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_OWN_BASE_LO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_OWN_BASE_HI = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_OWN_LIMIT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_OWN_CTRL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_BUMP = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_SELECT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_EPOCH_VALUE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHOOTDOWN = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SD_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SD_TIMEOUT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_SIZE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_HEAD = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_TAIL = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_OVERFLOW = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERROR = 12'h068;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h5047_4F01;
  localparam logic [31:0] SD_TIMEOUT_RESET = 32'h0001_0000;
  localparam int unsigned RING_SIZE_W = 4;

  localparam int unsigned REGION_INDEX_W = PA_W - 21;
  localparam int unsigned OWN_BASE_LSB = 3;
  localparam int unsigned LOG_BASE_LSB = 5;
  localparam int unsigned PA_HIGH_W = PA_W - 32;

  // Interrupt and error bits
  localparam int unsigned IRQ_LOG_NOT_EMPTY = 0;
  localparam int unsigned IRQ_LOG_WRITE_ERROR = 1;
  localparam int unsigned IRQ_UNDERFLOW = 2;
  localparam int unsigned IRQ_SD_DONE = 3;
  localparam int unsigned IRQ_SD_TIMEOUT = 4;
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned ERROR_UNDERFLOW = 0;
  localparam int unsigned ERROR_LOG_WRITE = 1;
  localparam int unsigned ERROR_W = 2;

  localparam int unsigned EPOCH_VALUE_PARKED = 24;

  // Write-enable select, one bit per writable register
  typedef struct packed {
    logic own_base_lo;
    logic own_base_hi;
    logic own_limit;
    logic own_ctrl;
    logic epoch_bump;
    logic epoch_select;
    logic shootdown;
    logic sd_timeout;
    logic log_base_lo;
    logic log_base_hi;
    logic log_size;
    logic log_tail;
    logic irq_status;
    logic irq_enable;
    logic error;
  } write_select_t;

  // Context CSRs
  csr_state_t            csr_q;
  logic       [     3:0] csr_mode;
  logic       [VA_W-1:0] csr_data;

  assign csr_data = core_csr_write_i.data;
  assign csr_mode = csr_data[63:60];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_q <= '0;
    end else if (core_csr_valid_i) begin
      case (core_csr_write_i.select)
        CSR_SATP: begin
          if (csr_mode inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48}) begin
            csr_q.satp_mode <= (csr_mode == SATP_MODE_SV39) ? S1_SV39 :
                               (csr_mode == SATP_MODE_SV48) ? S1_SV48 : S1_BARE;
            csr_q.satp_asid <= csr_data[59:44];
            csr_q.satp_ppn <= csr_data[ROOT_PPN_W-1:0];
          end
        end
        CSR_VSATP: begin
          if (csr_mode inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48}) begin
            csr_q.vsatp_mode <= (csr_mode == SATP_MODE_SV39) ? S1_SV39 :
                                (csr_mode == SATP_MODE_SV48) ? S1_SV48 : S1_BARE;
            csr_q.vsatp_asid <= csr_data[59:44];
            csr_q.vsatp_ppn <= csr_data[ROOT_PPN_W-1:0];
          end
        end
        CSR_HGATP: begin
          // hgatp fields are WARL, so an unsupported MODE keeps the old mode and the rest is
          // written. PPN[1:0] read as zero because the Sv39x4 and Sv48x4 roots are 16 KiB aligned.
          if (csr_mode inside {SATP_MODE_BARE, SATP_MODE_SV39, SATP_MODE_SV48}) begin
            csr_q.hgatp_mode <= (csr_mode == SATP_MODE_SV39) ? G_SV39X4 :
                                (csr_mode == SATP_MODE_SV48) ? G_SV48X4 : G_BARE;
          end
          csr_q.hgatp_vmid <= csr_data[44+:VMID_W];
          csr_q.hgatp_ppn  <= {csr_data[ROOT_PPN_W-1:2], 2'b00};
        end
        CSR_MSTATUS: begin
          csr_q.mstatus_sum <= csr_data[MSTATUS_SUM_BIT];
          csr_q.mstatus_mxr <= csr_data[MSTATUS_MXR_BIT];
        end
        CSR_VSSTATUS: begin
          csr_q.vsstatus_sum <= csr_data[MSTATUS_SUM_BIT];
          csr_q.vsstatus_mxr <= csr_data[MSTATUS_MXR_BIT];
        end
        CSR_MENVCFG: begin
          csr_q.menvcfg_pbmte <= csr_data[ENVCFG_PBMTE_BIT];
        end
        CSR_HENVCFG: begin
          csr_q.henvcfg_pbmte <= csr_data[ENVCFG_PBMTE_BIT];
        end
        CSR_ENCLAVE: begin
          csr_q.enclave <= csr_data[ENCLAVE_W-1:0];
        end
      endcase
    end
  end

  assign regs_tlb_csr_o = csr_q;
  assign core_enclave_o = csr_q.enclave;

  // Monitor registers
  logic          [   31:OWN_BASE_LSB] own_base_lo_q;
  logic          [     PA_HIGH_W-1:0] own_base_hi_q;
  logic          [REGION_INDEX_W-1:0] own_limit_q;
  logic                               own_enable_q;
  logic          [     ENCLAVE_W-1:0] epoch_select_q;
  logic          [              31:0] sd_timeout_q;
  logic          [   31:LOG_BASE_LSB] log_base_lo_q;
  logic          [     PA_HIGH_W-1:0] log_base_hi_q;
  logic          [   LOG_INDEX_W-1:0] log_size_q;
  logic          [   LOG_INDEX_W-1:0] log_tail_q;
  logic          [         IRQ_W-1:1] irq_status_q;
  logic          [         IRQ_W-1:0] irq_enable_q;
  logic          [       ERROR_W-1:0] error_q;

  // APB setup phase: decode and read
  logic                               setup;
  logic                               addr_mapped;
  logic                               addr_read_only;
  logic          [    APB_DATA_W-1:0] read_data;
  write_select_t                      write_select;
  logic          [         IRQ_W-1:0] irq_status_read;

  // A setup phase in the first cycle after reset is taken like any other
  assign setup = apb_psel_i && !apb_penable_i;

  always_comb begin
    irq_status_read                    = {irq_status_q, 1'b0};
    irq_status_read[IRQ_LOG_NOT_EMPTY] = (fault_regs_status_i.head != log_tail_q);
  end

  always_comb begin
    addr_mapped    = 1'b1;
    addr_read_only = 1'b0;
    read_data      = '0;
    case (apb_paddr_i)
      ADDR_ID: begin
        addr_read_only = 1'b1;
        read_data      = BLOCK_ID;
      end
      ADDR_NODE: begin
        addr_read_only = 1'b1;
        read_data[NODE_W-1:0] = node_id_i;
        read_data[8+:RING_SIZE_W] = RING_SIZE_W'(RING_NODES);
      end
      ADDR_OWN_BASE_LO: read_data[31:OWN_BASE_LSB] = own_base_lo_q;
      ADDR_OWN_BASE_HI: read_data[PA_HIGH_W-1:0] = own_base_hi_q;
      ADDR_OWN_LIMIT: read_data[REGION_INDEX_W-1:0] = own_limit_q;
      ADDR_OWN_CTRL: read_data[0] = own_enable_q;
      ADDR_EPOCH_BUMP: read_data = '0;
      ADDR_EPOCH_SELECT: read_data[ENCLAVE_W-1:0] = epoch_select_q;
      ADDR_EPOCH_VALUE: begin
        addr_read_only = 1'b1;
        read_data[7:0] = epoch_regs_readback_i.epoch;
        read_data[15:8] = epoch_regs_readback_i.current;
        read_data[23:16] = epoch_regs_readback_i.previous;
        read_data[EPOCH_VALUE_PARKED] = epoch_regs_parked_i[epoch_select_q];
      end
      ADDR_SHOOTDOWN: read_data = '0;
      ADDR_SD_STATUS: begin
        addr_read_only = 1'b1;
        read_data[0]   = sdn_regs_status_i.busy;
        read_data[1]   = sdn_regs_status_i.done;
        read_data[2]   = sdn_regs_status_i.timeout;
      end
      ADDR_SD_TIMEOUT: read_data = sd_timeout_q;
      ADDR_LOG_BASE_LO: read_data[31:LOG_BASE_LSB] = log_base_lo_q;
      ADDR_LOG_BASE_HI: read_data[PA_HIGH_W-1:0] = log_base_hi_q;
      ADDR_LOG_SIZE: read_data[LOG_INDEX_W-1:0] = log_size_q;
      ADDR_LOG_HEAD: begin
        addr_read_only = 1'b1;
        read_data[LOG_INDEX_W-1:0] = fault_regs_status_i.head;
      end
      ADDR_LOG_TAIL: read_data[LOG_INDEX_W-1:0] = log_tail_q;
      ADDR_LOG_OVERFLOW: begin
        addr_read_only = 1'b1;
        read_data[LOG_INDEX_W-1:0] = fault_regs_status_i.overflow;
      end
      ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_read;
      ADDR_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      ADDR_ERROR: read_data[ERROR_W-1:0] = error_q;
      default: addr_mapped = 1'b0;
    endcase
  end

  always_comb begin
    write_select = '0;
    if (apb_pwrite_i && addr_mapped && !addr_read_only) begin
      write_select.own_base_lo  = (apb_paddr_i == ADDR_OWN_BASE_LO);
      write_select.own_base_hi  = (apb_paddr_i == ADDR_OWN_BASE_HI);
      write_select.own_limit    = (apb_paddr_i == ADDR_OWN_LIMIT);
      write_select.own_ctrl     = (apb_paddr_i == ADDR_OWN_CTRL);
      write_select.epoch_bump   = (apb_paddr_i == ADDR_EPOCH_BUMP);
      write_select.epoch_select = (apb_paddr_i == ADDR_EPOCH_SELECT);
      write_select.shootdown    = (apb_paddr_i == ADDR_SHOOTDOWN);
      write_select.sd_timeout   = (apb_paddr_i == ADDR_SD_TIMEOUT);
      write_select.log_base_lo  = (apb_paddr_i == ADDR_LOG_BASE_LO);
      write_select.log_base_hi  = (apb_paddr_i == ADDR_LOG_BASE_HI);
      write_select.log_size     = (apb_paddr_i == ADDR_LOG_SIZE);
      write_select.log_tail     = (apb_paddr_i == ADDR_LOG_TAIL);
      write_select.irq_status   = (apb_paddr_i == ADDR_IRQ_STATUS);
      write_select.irq_enable   = (apb_paddr_i == ADDR_IRQ_ENABLE);
      write_select.error        = (apb_paddr_i == ADDR_ERROR);
    end
  end

  // APB access phase
  logic                           access_q;
  logic                           access_error_q;
  logic          [APB_DATA_W-1:0] read_data_q;
  write_select_t                  write_select_q;
  logic                           access_done;
  logic                           shootdown_refused;
  write_select_t                  write_commit;

  assign shootdown_refused = write_select_q.shootdown && !sdn_regs_shootdown_accept_i;
  assign access_done       = access_q && (!write_select_q.epoch_bump || sdn_regs_bump_ready_i);
  assign write_commit      = access_done ? write_select_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q       <= 1'b0;
      access_error_q <= 1'b0;
      write_select_q <= '0;
    end else begin
      if (setup) begin
        access_q       <= 1'b1;
        access_error_q <= !addr_mapped || (apb_pwrite_i && addr_read_only);
        write_select_q <= write_select;
      end else if (access_done) begin
        access_q       <= 1'b0;
        access_error_q <= 1'b0;
        write_select_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup) begin
      read_data_q <= read_data;
    end
  end

  assign apb_pready_o  = access_done;
  assign apb_pslverr_o = access_done && (access_error_q || shootdown_refused);
  assign apb_prdata_o  = access_q ? read_data_q : '0;

  // Commands to the ring node: bump held until it takes effect, shootdown for its access cycle
  logic [ENCLAVE_W-1:0] command_enclave_q;
  logic                 command_scope_all_q;

  always_ff @(posedge clk_i) begin
    if (setup) begin
      command_enclave_q   <= apb_pwdata_i[ENCLAVE_W-1:0];
      command_scope_all_q <= apb_pwdata_i[8];
    end
  end

  assign regs_sdn_bump_valid_o          = access_q && write_select_q.epoch_bump;
  assign regs_sdn_bump_enclave_o        = command_enclave_q;
  assign regs_sdn_shootdown_valid_o     = access_q && write_select_q.shootdown;
  assign regs_sdn_shootdown_o.enclave   = command_enclave_q;
  assign regs_sdn_shootdown_o.scope_all = command_scope_all_q;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_base_lo_q  <= '0;
      own_base_hi_q  <= '0;
      own_limit_q    <= '0;
      own_enable_q   <= 1'b0;
      epoch_select_q <= '0;
      sd_timeout_q   <= SD_TIMEOUT_RESET;
      log_base_lo_q  <= '0;
      log_base_hi_q  <= '0;
      log_size_q     <= '0;
      log_tail_q     <= '0;
      irq_enable_q   <= '0;
    end else begin
      if (write_commit.own_base_lo) begin
        own_base_lo_q <= apb_pwdata_i[31:OWN_BASE_LSB];
      end
      if (write_commit.own_base_hi) begin
        own_base_hi_q <= apb_pwdata_i[PA_HIGH_W-1:0];
      end
      if (write_commit.own_limit) begin
        own_limit_q <= apb_pwdata_i[REGION_INDEX_W-1:0];
      end
      if (write_commit.own_ctrl) begin
        own_enable_q <= apb_pwdata_i[0];
      end
      if (write_commit.epoch_select) begin
        epoch_select_q <= apb_pwdata_i[ENCLAVE_W-1:0];
      end
      if (write_commit.sd_timeout) begin
        sd_timeout_q <= apb_pwdata_i;
      end
      if (write_commit.log_base_lo) begin
        log_base_lo_q <= apb_pwdata_i[31:LOG_BASE_LSB];
      end
      if (write_commit.log_base_hi) begin
        log_base_hi_q <= apb_pwdata_i[PA_HIGH_W-1:0];
      end
      if (write_commit.log_size) begin
        log_size_q <= apb_pwdata_i[LOG_INDEX_W-1:0];
      end
      if (write_commit.log_tail) begin
        log_tail_q <= apb_pwdata_i[LOG_INDEX_W-1:0];
      end
      if (write_commit.irq_enable) begin
        irq_enable_q <= apb_pwdata_i[IRQ_W-1:0];
      end
    end
  end

  // Interrupt sources, taken on their rising edge
  logic               write_error_seen_q;
  logic               underflow_seen_q;
  logic               sd_done_seen_q;
  logic               sd_timeout_seen_q;
  logic [  IRQ_W-1:0] irq_set;
  logic [  IRQ_W-1:1] irq_clear;
  logic [ERROR_W-1:0] error_set;
  logic [ERROR_W-1:0] error_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_seen_q <= 1'b0;
      underflow_seen_q   <= 1'b0;
      sd_done_seen_q     <= 1'b0;
      sd_timeout_seen_q  <= 1'b0;
    end else begin
      write_error_seen_q <= fault_regs_status_i.write_error;
      underflow_seen_q   <= epoch_regs_underflow_i;
      sd_done_seen_q     <= sdn_regs_status_i.done;
      sd_timeout_seen_q  <= sdn_regs_status_i.timeout;
    end
  end

  always_comb begin
    irq_set                      = '0;
    irq_set[IRQ_LOG_WRITE_ERROR] = fault_regs_status_i.write_error && !write_error_seen_q;
    irq_set[IRQ_UNDERFLOW]       = epoch_regs_underflow_i && !underflow_seen_q;
    irq_set[IRQ_SD_DONE]         = sdn_regs_status_i.done && !sd_done_seen_q;
    irq_set[IRQ_SD_TIMEOUT]      = sdn_regs_status_i.timeout && !sd_timeout_seen_q;

    error_set                    = '0;
    error_set[ERROR_UNDERFLOW]   = irq_set[IRQ_UNDERFLOW];
    error_set[ERROR_LOG_WRITE]   = irq_set[IRQ_LOG_WRITE_ERROR];

    irq_clear                    = write_commit.irq_status ? apb_pwdata_i[IRQ_W-1:1] : '0;
    error_clear                  = write_commit.error ? apb_pwdata_i[ERROR_W-1:0] : '0;
  end

  // A source that rises in the cycle of a clearing write stays set. Only the sticky
  // sources are held, because bit 0 (log not empty) is read live from the head and tail.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      error_q      <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set[IRQ_W-1:1];
      error_q      <= (error_q & ~error_clear) | error_set;
    end
  end

  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_read & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Configuration outputs
  assign regs_own_config_o.enable = own_enable_q;
  assign regs_own_config_o.base = {own_base_hi_q, own_base_lo_q, OWN_BASE_LSB'(0)};
  assign regs_own_config_o.limit = PA_W'(own_limit_q);

  // Pulses in the commit cycle, while pgo_own still sees the old configuration
  assign regs_own_flush_o = write_commit.own_base_lo || write_commit.own_base_hi
                         || write_commit.own_limit || write_commit.own_ctrl;

  assign regs_fault_config_o.base = {log_base_hi_q, log_base_lo_q, LOG_BASE_LSB'(0)};
  assign regs_fault_config_o.size = log_size_q;
  assign regs_fault_config_o.tail = log_tail_q;

  assign regs_sdn_timeout_o = sd_timeout_q;
  assign regs_epoch_enclave_o = epoch_select_q;

  // Registers are written whole and protection is not checked
  logic unused_apb;
  assign unused_apb = ^{apb_pstrb_i, apb_pprot_i, write_commit.epoch_bump, write_commit.shootdown};

endmodule
