// Register block: the APB slave in pclk, the configuration banks and the read bridge in clk, and
// the crossings between them. Core register reads leave through the rd_* port to the error
// controller.

`include "bpf_assert.svh"

module bpf_register_block
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            pclk_i,
    input  logic            presetn_i,
    input  logic            psel_i,
    input  logic            penable_i,
    input  logic            pwrite_i,
    input  bpf_addr_t       paddr_i,
    input  bpf_data_t       pwdata_i,
    output bpf_data_t       prdata_o,
    output logic            pready_o,
    output logic            pslverr_o,
    input  logic            orbit_start_i,
    output bpf_cfg_t  [1:0] cfg_o,
    output logic            epoch_o,
    output logic            abort_apb_o,
    output logic            resync_req_o,
    output logic            clear_o,
    output logic            rd_req_o,
    output bpf_addr_t       rd_addr_o,
    input  bpf_data_t       rd_data_i,
    input  logic            rd_ack_i
);

  // APB domain
  bpf_cfg_t shadow;

  logic commit_req;
  logic commit_busy;
  logic commit_ack;
  logic resync_req;
  logic resync_ack;
  logic clear_req;
  logic clear_ack;
  logic read_req;
  bpf_addr_t read_addr;
  logic read_ack;
  bpf_data_t read_data;
  logic core_notice;
  logic core_notice_ack;
  logic apb_open;
  bpf_ctrl_req_t req_done;
  bpf_ctrl_req_t req_seen;
  bpf_ctrl_req_t req_took;

  // Core reset in the APB domain, for the completion toggles of the request writes, which an
  // APB reset must not clear
  logic core_rst_apb_n;

  bpf_reset_sync u_core_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_apb_n)
  );

  bpf_apb_regs #(
      .BUILD(BUILD)
  ) u_apb_regs (
      .pclk_i   (pclk_i),
      .presetn_i(presetn_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .shadow_o (shadow),

      .commit_req_o     (commit_req),
      .commit_busy_i    (commit_busy),
      .commit_ack_i     (commit_ack),
      .resync_req_o     (resync_req),
      .resync_ack_i     (resync_ack),
      .clear_req_o      (clear_req),
      .clear_ack_i      (clear_ack),
      .read_req_o       (read_req),
      .read_addr_o      (read_addr),
      .read_ack_i       (read_ack),
      .read_data_i      (read_data),
      .core_notice_i    (core_notice),
      .core_notice_ack_o(core_notice_ack),
      .apb_open_i       (apb_open),
      .core_rst_ni      (core_rst_apb_n),
      .req_done_o       (req_done),
      .req_seen_i       (req_seen),
      .req_took_i       (req_took)
  );

  // APB reset in the core domain. It asserts with the APB reset, however short, and releases
  // two core clocks after it, so the core sees every APB reset for at least one clock.
  logic apb_rst_core_n;

  bpf_reset_sync u_apb_reset_sync (
      .clk_i (clk_i),
      .rst_ni(presetn_i),
      .rst_no(apb_rst_core_n)
  );

  // Core domain
  logic apb_ready;
  logic read_busy;

  bpf_cfg_ctrl u_cfg_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_rst_ni   (apb_rst_core_n),
      .commit_req_i (commit_req),
      .commit_busy_o(commit_busy),
      .commit_ack_o (commit_ack),
      .shadow_i     (shadow),
      .resync_req_i (resync_req),
      .resync_ack_o (resync_ack),
      .clear_req_i  (clear_req),
      .clear_ack_o  (clear_ack),
      .req_done_i   (req_done),
      .req_seen_o   (req_seen),
      .req_took_o   (req_took),

      .notice_o     (core_notice),
      .notice_ack_i (core_notice_ack),
      .read_busy_i  (read_busy),
      .apb_ready_o  (apb_ready),
      .apb_open_o   (apb_open),
      .resync_req_o (resync_req_o),
      .clear_o      (clear_o),
      .orbit_start_i(orbit_start_i),
      .cfg_o        (cfg_o),
      .epoch_o      (epoch_o),
      .abort_apb_o  (abort_apb_o)
  );

  bpf_core_read_bridge u_read_bridge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (apb_ready),
      .req_i    (read_req),
      .addr_i   (read_addr),
      .ack_o    (read_ack),
      .data_o   (read_data),
      .busy_o   (read_busy),
      .rd_req_o (rd_req_o),
      .rd_addr_o(rd_addr_o),
      .rd_data_i(rd_data_i),
      .rd_ack_i (rd_ack_i)
  );

  `BPF_ASSERT(ResyncPulseSingle, resync_req_o |=> !resync_req_o, clk_i, rst_ni)
  `BPF_ASSERT(ClearPulseSingle, clear_o |=> !clear_o, clk_i, rst_ni)

endmodule
