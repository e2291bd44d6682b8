// Butuan-PF top level: reset synchronizers, the event pipeline and the register block.

`include "bpf_assert.svh"

module bpf_top
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  bpf_word_t [num_links(BUILD)-1:0] link_data_i,
    input  logic      [num_links(BUILD)-1:0] link_valid_i,
    input  logic      [num_links(BUILD)-1:0] link_ctrl_i,
    input  logic      [num_links(BUILD)-1:0] link_up_i,
    input  logic                             bc0_i,
    input  logic                             ocr_i,
    output bpf_word_t [       OUT_LINKS-1:0] out_data_o,
    output logic      [       OUT_LINKS-1:0] out_valid_o,
    output logic      [       OUT_LINKS-1:0] out_ctrl_o,
    input  logic                             pclk_i,
    input  logic                             presetn_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  bpf_addr_t                        paddr_i,
    input  bpf_data_t                        pwdata_i,
    output bpf_data_t                        prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o
);

  localparam int unsigned NumLinks = num_links(BUILD);
  localparam int unsigned NumRegions = num_regions(BUILD);

  // Resets
  logic rst_n;
  logic prst_n;

  bpf_reset_sync u_core_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  bpf_reset_sync u_apb_reset (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .rst_no(prst_n)
  );

  // Register block
  bpf_cfg_t [1:0] cfg;
  logic epoch;
  logic abort_apb;
  logic resync_req;
  logic clear;
  logic rd_req;
  bpf_addr_t rd_addr;
  bpf_data_t rd_data;
  logic rd_ack;
  logic orbit_start;

  bpf_register_block #(
      .BUILD(BUILD)
  ) u_register_block (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .pclk_i       (pclk_i),
      .presetn_i    (prst_n),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .orbit_start_i(orbit_start),
      .cfg_o        (cfg),
      .epoch_o      (epoch),
      .abort_apb_o  (abort_apb),
      .resync_req_o (resync_req),
      .clear_o      (clear),
      .rd_req_o     (rd_req),
      .rd_addr_o    (rd_addr),
      .rd_data_i    (rd_data),
      .rd_ack_i     (rd_ack)
  );

  // Timebase
  bpf_sched_t sched;
  bpf_tb_flags_t tb_flags;
  logic running;
  logic resync_active;
  logic requalify;
  logic skip_pulse;
  logic resync_pulse;
  logic bc0_error_pulse;
  bpf_link_state_e [NumLinks-1:0] link_state;
  bpf_link_state_e [NumLinks-1:0] link_state_now;

  bpf_timebase #(
      .BUILD(BUILD)
  ) u_timebase (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .bc0_i            (bc0_i),
      .ocr_i            (ocr_i),
      .resync_req_i     (resync_req),
      .cfg_i            (cfg),
      .epoch_i          (epoch),
      .link_state_i     (link_state_now),
      .link_up_i        (link_up_i),
      .sched_o          (sched),
      .flags_o          (tb_flags),
      .running_o        (running),
      .resync_active_o  (resync_active),
      .orbit_start_o    (orbit_start),
      .requalify_o      (requalify),
      .skip_pulse_o     (skip_pulse),
      .resync_pulse_o   (resync_pulse),
      .bc0_error_pulse_o(bc0_error_pulse)
  );

  // Link ingress
  logic row_valid;
  logic [5:0] row_index;
  bpf_word_t [NumLinks-1:0] row_data;
  bpf_tag_t row_tag;
  logic ingress_valid;
  bpf_ingress_report_t ingress_report;
  bpf_tag_t ingress_tag;
  logic [NumLinks-1:0] eb_scrub_corrected;

  bpf_ingress #(
      .BUILD(BUILD)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .link_data_i      (link_data_i),
      .link_valid_i     (link_valid_i),
      .link_ctrl_i      (link_ctrl_i),
      .link_up_i        (link_up_i),
      .sched_i          (sched),
      .cfg_i            (cfg),
      .requalify_i      (requalify),
      .row_valid_o      (row_valid),
      .row_index_o      (row_index),
      .row_data_o       (row_data),
      .row_tag_o        (row_tag),
      .report_valid_o   (ingress_valid),
      .report_o         (ingress_report),
      .report_tag_o     (ingress_tag),
      .link_state_o     (link_state),
      .link_state_now_o (link_state_now),
      .scrub_corrected_o(eb_scrub_corrected)
  );

  // Regionizer
  bpf_region_store_t [NumRegions-1:0] store;
  logic store_valid;
  bpf_tag_t store_tag;
  bpf_region_report_t [NumRegions-1:0] region_report;

  bpf_regionizer #(
      .BUILD(BUILD)
  ) u_regionizer (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .row_valid_i  (row_valid),
      .row_index_i  (row_index),
      .row_data_i   (row_data),
      .row_tag_i    (row_tag),
      .cfg_i        (cfg),
      .sched_i      (sched),
      .store_o      (store),
      .store_valid_o(store_valid),
      .store_tag_o  (store_tag),
      .report_o     (region_report)
  );

  // Vertex finder
  bpf_vertex_t vertex;
  logic vertex_valid;
  bpf_tag_t vertex_tag;

  bpf_vertex_finder #(
      .BUILD(BUILD)
  ) u_vertex_finder (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .row_valid_i   (row_valid),
      .row_index_i   (row_index),
      .row_data_i    (row_data),
      .row_tag_i     (row_tag),
      .cfg_i         (cfg),
      .sched_i       (sched),
      .vertex_o      (vertex),
      .vertex_valid_o(vertex_valid),
      .vertex_tag_o  (vertex_tag)
  );

  // Region engines
  logic cand_rd_en;
  logic [4:0] cand_rd_addr;
  bpf_cand_t [NumRegions-1:0][1:0] cand_rd_data;
  logic [NumRegions-1:0][1:0] cand_rd_corrected;
  logic [NumRegions-1:0][1:0] cand_rd_uncorrectable;
  logic [NumRegions-1:0][1:0] cb_scrub_corrected;

  for (genvar r = 0; r < NumRegions; r++) begin : gen_engine
    bpf_region_engine #(
        .REGION(r)
    ) u_region_engine (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_n),
        .cfg_i                  (cfg),
        .sched_i                (sched),
        .store_i                (store[r]),
        .store_valid_i          (store_valid),
        .store_tag_i            (store_tag),
        .vertex_i               (vertex),
        .vertex_valid_i         (vertex_valid),
        .vertex_tag_i           (vertex_tag),
        .cand_rd_en_i           (cand_rd_en),
        .cand_rd_addr_i         (cand_rd_addr),
        .cand_rd_data_o         (cand_rd_data[r]),
        .cand_rd_corrected_o    (cand_rd_corrected[r]),
        .cand_rd_uncorrectable_o(cand_rd_uncorrectable[r]),
        .scrub_corrected_o      (cb_scrub_corrected[r])
    );
  end

  // Global sorter
  logic merge_valid;
  logic [5:0] merge_index;
  bpf_cand_t [1:0] merge_data;
  bpf_tag_t merge_tag;
  logic sorter_valid;
  bpf_tag_t sorter_tag;
  logic sorter_uncorrectable;
  logic [CB_CORRECTED_W-1:0] sorter_corrected;

  bpf_global_sorter #(
      .BUILD(BUILD)
  ) u_global_sorter (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .sched_i                (sched),
      .cand_rd_en_o           (cand_rd_en),
      .cand_rd_addr_o         (cand_rd_addr),
      .cand_rd_data_i         (cand_rd_data),
      .cand_rd_corrected_i    (cand_rd_corrected),
      .cand_rd_uncorrectable_i(cand_rd_uncorrectable),
      .merge_valid_o          (merge_valid),
      .merge_index_o          (merge_index),
      .merge_data_o           (merge_data),
      .merge_tag_o            (merge_tag),
      .report_valid_o         (sorter_valid),
      .report_tag_o           (sorter_tag),
      .report_uncorrectable_o (sorter_uncorrectable),
      .report_corrected_o     (sorter_corrected)
  );

  // Event objects
  bpf_word_t [OBJ_LIVE_WORDS-1:0] obj_bank;
  bpf_tag_t obj_bank_tag;
  logic jet_overflow_valid;
  logic jet_overflow;
  bpf_tag_t jet_overflow_tag;
  logic tau_overflow;

  bpf_object_stage u_object_stage (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .sched_i             (sched),
      .merge_valid_i       (merge_valid),
      .merge_index_i       (merge_index),
      .merge_data_i        (merge_data),
      .merge_tag_i         (merge_tag),
      .bank_o              (obj_bank),
      .bank_tag_o          (obj_bank_tag),
      .jet_overflow_valid_o(jet_overflow_valid),
      .jet_overflow_o      (jet_overflow),
      .jet_overflow_tag_o  (jet_overflow_tag),
      .tau_overflow_o      (tau_overflow)
  );

  // Output framer
  bpf_error_word_t err_word;
  logic err_word_valid;
  bpf_tag_t err_word_tag;
  logic [1:0] ob_corrected;
  logic [1:0] ob_uncorrectable;
  logic event_sent;

  bpf_output_framer u_output_framer (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .sched_i           (sched),
      .merge_valid_i     (merge_valid),
      .merge_index_i     (merge_index),
      .merge_data_i      (merge_data),
      .merge_tag_i       (merge_tag),
      .vertex_i          (vertex),
      .vertex_valid_i    (vertex_valid),
      .vertex_tag_i      (vertex_tag),
      .err_word_i        (err_word),
      .err_word_valid_i  (err_word_valid),
      .err_word_tag_i    (err_word_tag),
      .obj_bank_i        (obj_bank),
      .obj_bank_tag_i    (obj_bank_tag),
      .out_data_o        (out_data_o),
      .out_valid_o       (out_valid_o),
      .out_ctrl_o        (out_ctrl_o),
      .ob_corrected_o    (ob_corrected),
      .ob_uncorrectable_o(ob_uncorrectable),
      .event_sent_o      (event_sent)
  );

  // Error and recovery controller
  bpf_error_ctrl #(
      .BUILD(BUILD)
  ) u_error_ctrl (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .sched_i               (sched),
      .tb_flags_i            (tb_flags),
      .skip_pulse_i          (skip_pulse),
      .resync_pulse_i        (resync_pulse),
      .bc0_error_pulse_i     (bc0_error_pulse),
      .running_i             (running),
      .resync_active_i       (resync_active),
      .ingress_valid_i       (ingress_valid),
      .ingress_report_i      (ingress_report),
      .ingress_tag_i         (ingress_tag),
      .eb_scrub_corrected_i  (eb_scrub_corrected),
      .link_state_i          (link_state),
      .region_valid_i        (store_valid),
      .region_tag_i          (store_tag),
      .region_report_i       (region_report),
      .cb_scrub_corrected_i  (cb_scrub_corrected),
      .sorter_valid_i        (sorter_valid),
      .sorter_tag_i          (sorter_tag),
      .sorter_uncorrectable_i(sorter_uncorrectable),
      .sorter_corrected_i    (sorter_corrected),
      .ob_corrected_i        (ob_corrected),
      .ob_uncorrectable_i    (ob_uncorrectable),
      .event_sent_i          (event_sent),
      .jet_overflow_valid_i  (jet_overflow_valid),
      .jet_overflow_i        (jet_overflow),
      .jet_overflow_tag_i    (jet_overflow_tag),
      .tau_overflow_i        (tau_overflow),
      .clear_i               (clear),
      .epoch_i               (epoch),
      .abort_apb_i           (abort_apb),
      .rd_req_i              (rd_req),
      .rd_addr_i             (rd_addr),
      .rd_data_o             (rd_data),
      .rd_ack_o              (rd_ack),
      .err_word_o            (err_word),
      .err_word_valid_o      (err_word_valid),
      .err_word_tag_o        (err_word_tag)
  );

  `BPF_ASSERT(ErrorWordOnFrame, err_word_valid |-> $past(sched.frame.pulse), clk_i, rst_n)
  `BPF_ASSERT(ErrorWordTag, err_word_valid |-> err_word_tag == $past(sched.frame.tag), clk_i, rst_n)

endmodule
