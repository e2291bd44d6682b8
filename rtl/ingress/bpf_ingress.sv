// Link ingress: one lane and one event buffer per link, and the release of each event's rows.
// Link inputs and the strobes the lanes use are registered once here, so every lane sees the
// same one-clock delay. From row_release the buffers of the delivered links are read in lockstep,
// one row per clock, and the rows of undelivered links, null words and words with a double-bit
// error are zeroed. The event report follows the last row.

`include "bpf_assert.svh"

module bpf_ingress
  import bpf_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL,
    // Links built. Fewer than num_links(BUILD) is only for a reduced-size layout.
    parameter int unsigned LINKS = num_links(BUILD)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  bpf_word_t           [LINKS-1:0] link_data_i,
    input  logic                [LINKS-1:0] link_valid_i,
    input  logic                [LINKS-1:0] link_ctrl_i,
    input  logic                [LINKS-1:0] link_up_i,
    input  bpf_sched_t                      sched_i,
    input  bpf_cfg_t            [      1:0] cfg_i,
    input  logic                            requalify_i,
    output logic                            row_valid_o,
    output logic                [      5:0] row_index_o,
    output bpf_word_t           [LINKS-1:0] row_data_o,
    output bpf_tag_t                        row_tag_o,
    output logic                            report_valid_o,
    output bpf_ingress_report_t             report_o,
    output bpf_tag_t                        report_tag_o,
    output bpf_link_state_e     [LINKS-1:0] link_state_o,
    output bpf_link_state_e     [LINKS-1:0] link_state_now_o,
    output logic                [LINKS-1:0] scrub_corrected_o
);

  localparam int unsigned NumLinks = LINKS;
  localparam logic [5:0] LastRow = 6'(PAYLOAD_WORDS - 1);
  localparam int unsigned CountWidth = $clog2(NumLinks + 1);

  // Input registers
  bpf_word_t   [NumLinks-1:0] data_q;
  logic        [NumLinks-1:0] valid_q;
  logic        [NumLinks-1:0] ctrl_q;
  logic        [NumLinks-1:0] up_q;
  bpf_strobe_t                slot_start_q;
  bpf_strobe_t                deadline_q;
  logic                       requalify_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ctrl_q <= '0;
      up_q <= '0;
      slot_start_q <= '0;
      deadline_q <= '0;
      requalify_q <= 1'b0;
    end else begin
      valid_q <= link_valid_i;
      ctrl_q <= link_ctrl_i;
      up_q <= link_up_i;
      slot_start_q <= sched_i.slot_start;
      deadline_q <= sched_i.deadline;
      requalify_q <= requalify_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= link_data_i;
  end

  // Header window, N(k) to N(k) + 8 on the delayed clock
  logic     [3:0] window_left_q;
  bpf_tag_t       window_tag_q;
  logic           window_open;
  bpf_tag_t       window_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_left_q <= '0;
      window_tag_q  <= '0;
    end else if (slot_start_q.pulse) begin
      window_left_q <= 4'(DESKEW_WORDS);
      window_tag_q  <= slot_start_q.tag;
    end else if (window_left_q != '0) begin
      window_left_q <= window_left_q - 4'd1;
    end
  end

  assign window_open = slot_start_q.pulse || window_left_q != '0;
  assign window_tag  = slot_start_q.pulse ? slot_start_q.tag : window_tag_q;

  // Link mask of the slot whose window is open
  logic [MAX_LINKS-1:0] window_mask;

  assign window_mask = cfg_i[window_tag.epoch].link_mask;

  // Configuration of the event at its verdict
  logic [MAX_LINKS-1:0] verdict_mask;
  logic [          7:0] verdict_qual_count;
  logic [          7:0] verdict_err_limit;

  assign verdict_mask = cfg_i[deadline_q.tag.epoch].link_mask;
  assign verdict_qual_count = cfg_i[deadline_q.tag.epoch].qual_count;
  assign verdict_err_limit = cfg_i[deadline_q.tag.epoch].err_limit;

  // Both banks on the pins' clock, for the link states the timebase sees
  logic [1:0][7:0] now_qual_count;
  logic [1:0][7:0] now_err_limit;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign now_qual_count[bank] = cfg_i[bank].qual_count;
    assign now_err_limit[bank]  = cfg_i[bank].err_limit;
  end

  // Release read control
  logic           release_q;
  logic     [5:0] release_row_q;
  logic           release_half_q;
  logic           read;
  logic     [6:0] read_addr;
  bpf_tag_t       event_tag_q;

  assign read = sched_i.row_release.pulse || release_q;
  assign read_addr = sched_i.row_release.pulse ? {sched_i.row_release.tag.seq[0], 6'd0} :
      {release_half_q, release_row_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
      release_row_q <= '0;
      release_half_q <= 1'b0;
      event_tag_q <= '0;
    end else if (sched_i.row_release.pulse) begin
      release_q <= 1'b1;
      release_row_q <= 6'd1;
      release_half_q <= sched_i.row_release.tag.seq[0];
      event_tag_q <= sched_i.row_release.tag;
    end else if (release_q) begin
      release_q <= release_row_q != LastRow;
      release_row_q <= release_row_q + 6'd1;
    end
  end

  // Lanes and buffers
  logic      [NumLinks-1:0] verdict_valid;
  bpf_tag_t  [NumLinks-1:0] verdict_tag;
  logic      [NumLinks-1:0] deliver;
  logic      [NumLinks-1:0] crc_error;
  logic      [NumLinks-1:0] id_error;
  logic      [NumLinks-1:0] missing;
  logic      [NumLinks-1:0] lock_lost;
  bpf_word_t [NumLinks-1:0] decoded;
  logic      [NumLinks-1:0] read_corrected;
  logic      [NumLinks-1:0] read_uncorrectable;

  // Verdicts of the event, latched at the release start
  logic      [NumLinks-1:0] event_deliver_q;
  logic      [NumLinks-1:0] event_crc_q;
  logic      [NumLinks-1:0] event_id_q;
  logic      [NumLinks-1:0] event_missing_q;
  logic      [NumLinks-1:0] event_lock_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_deliver_q <= '0;
      event_crc_q <= '0;
      event_id_q <= '0;
      event_missing_q <= '0;
      event_lock_lost_q <= '0;
    end else if (sched_i.row_release.pulse) begin
      event_deliver_q <= deliver;
      event_crc_q <= crc_error;
      event_id_q <= id_error;
      event_missing_q <= missing;
      event_lock_lost_q <= lock_lost;
    end
  end

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    logic            write;
    logic      [6:0] write_addr;
    bpf_word_t       write_data;
    logic            link_read;
    logic      [1:0] delivered_half;

    // Undelivered links are not read, so their clocks go to the scrubber
    assign link_read = sched_i.row_release.pulse ? deliver[l] : release_q && event_deliver_q[l];

    bpf_link_lane #(
        .LINK(l)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .word_i          (data_q[l]),
        .valid_i         (valid_q[l]),
        .ctrl_i          (ctrl_q[l]),
        .up_i            (up_q[l]),
        .window_open_i   (window_open),
        .window_tag_i    (window_tag),
        .window_masked_i (window_mask[l]),
        .slot_start_i    (slot_start_q),
        .deadline_i      (deadline_q),
        .requalify_i     (requalify_q),
        .masked_i        (verdict_mask[l]),
        .qual_count_i    (verdict_qual_count),
        .err_limit_i     (verdict_err_limit),
        .up_now_i        (link_up_i[l]),
        .requalify_now_i (requalify_i),
        .deadline_now_i  (sched_i.deadline),
        .qual_count_now_i(now_qual_count),
        .err_limit_now_i (now_err_limit),
        .write_o         (write),
        .write_addr_o    (write_addr),
        .write_data_o    (write_data),
        .verdict_valid_o (verdict_valid[l]),
        .verdict_tag_o   (verdict_tag[l]),
        .deliver_o       (deliver[l]),
        .crc_error_o     (crc_error[l]),
        .id_error_o      (id_error[l]),
        .missing_o       (missing[l]),
        .lock_lost_o     (lock_lost[l]),
        .delivered_half_o(delivered_half),
        .state_o         (link_state_o[l]),
        .state_now_o     (link_state_now_o[l])
    );

    bpf_event_buffer u_buffer (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .write_i             (write),
        .write_addr_i        (write_addr),
        .write_data_i        (write_data),
        .read_i              (link_read),
        .read_addr_i         (read_addr),
        .delivered_half_i    (delivered_half),
        .read_data_o         (decoded[l]),
        .read_corrected_o    (read_corrected[l]),
        .read_uncorrectable_o(read_uncorrectable[l]),
        .scrub_corrected_o   (scrub_corrected_o[l])
    );

    `BPF_ASSERT(VerdictTag, sched_i.row_release.pulse |-> verdict_tag[l] == sched_i.row_release.tag,
                clk_i, rst_ni)
  end

  // Row pipeline: read, RAM output, decode, zeroing
  logic [2:0]      stage_valid_q;
  logic [2:0][5:0] stage_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_row_q   <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], read};
      stage_row_q   <= {stage_row_q[1:0], read_addr[5:0]};
    end
  end

  // Zeroing and ECC accounting
  bpf_word_t [NumLinks-1:0] row_data_d;
  logic      [NumLinks-1:0] fixed;
  logic      [NumLinks-1:0] dropped;

  always_comb begin
    for (int unsigned l = 0; l < NumLinks; l++) begin
      fixed[l] = read_corrected[l];
      dropped[l] = event_deliver_q[l] && read_uncorrectable[l];
      row_data_d[l] = (event_deliver_q[l] && !read_uncorrectable[l] && decoded[l][WORD_W-1]) ?
          decoded[l] : '0;
    end
  end

  logic                           out_valid_q;
  logic      [               5:0] out_row_q;
  bpf_word_t [      NumLinks-1:0] out_data_q;
  logic      [    CountWidth-1:0] fixed_count_q;
  logic                           dropped_q;
  logic      [EB_CORRECTED_W-1:0] fixed_total_q;
  logic                           dropped_total_q;
  logic      [EB_CORRECTED_W-1:0] fixed_total;
  logic                           dropped_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_row_q <= '0;
      fixed_count_q <= '0;
      dropped_q <= 1'b0;
    end else begin
      out_valid_q <= stage_valid_q[2];
      out_row_q <= stage_row_q[2];
      fixed_count_q <= stage_valid_q[2] ? CountWidth'($countones(fixed)) : '0;
      dropped_q <= stage_valid_q[2] && |dropped;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= row_data_d;
  end

  // Corrections over the rows so far
  assign fixed_total   = (out_row_q == '0 ? '0 : fixed_total_q) + EB_CORRECTED_W'(fixed_count_q);
  assign dropped_total = dropped_q || (out_row_q != '0 && dropped_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_total_q   <= '0;
      dropped_total_q <= 1'b0;
    end else if (out_valid_q) begin
      fixed_total_q   <= fixed_total;
      dropped_total_q <= dropped_total;
    end
  end

  // Event report after the last row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_o <= 1'b0;
      report_o <= '0;
      report_tag_o <= '0;
    end else begin
      report_valid_o <= out_valid_q && out_row_q == LastRow;
      if (out_valid_q && out_row_q == LastRow) begin
        report_o <= '0;
        report_o.crc[NumLinks-1:0] <= event_crc_q;
        report_o.id_mismatch[NumLinks-1:0] <= event_id_q;
        report_o.missing[NumLinks-1:0] <= event_missing_q;
        report_o.lock_lost[NumLinks-1:0] <= event_lock_lost_q;
        report_o.ecc_uncorrectable <= dropped_total;
        report_o.ecc_corrected <= fixed_total;
        report_tag_o <= event_tag_q;
      end
    end
  end

  assign row_valid_o = out_valid_q;
  assign row_index_o = out_row_q;
  assign row_data_o  = out_data_q;
  assign row_tag_o   = event_tag_q;

  // Strobes of the later stages and unused mask bits of the small build are not needed here
  logic unused_inputs;

  assign unused_inputs = ^{
          sched_i.store,
          sched_i.link,
          sched_i.vertex,
          sched_i.pu,
          sched_i.sort,
          sched_i.merge,
          sched_i.frame,
          sched_i.out,
          verdict_mask,
          window_mask
      };

  // Checks
  `BPF_ASSERT(VerdictAtRelease, sched_i.row_release.pulse |-> &verdict_valid, clk_i, rst_ni)
  `BPF_ASSERT(LanesInStep, verdict_valid == '0 || verdict_valid == '1, clk_i, rst_ni)
  `BPF_ASSERT(ReleaseNotOverlapping, sched_i.row_release.pulse |-> !release_q, clk_i, rst_ni)
  `BPF_ASSERT(RowAfterRelease, row_valid_o && row_index_o == '0 |-> $past
                               (sched_i.row_release.pulse, T_ROW0 - T_RELEASE) && $past
                               (sched_i.row_release.tag, T_ROW0 - T_RELEASE) == row_tag_o, clk_i,
              rst_ni)
  `BPF_ASSERT(RowOrder, row_valid_o && row_index_o != '0 |-> $past(row_valid_o) && $past
                        (row_index_o) == row_index_o - 6'd1, clk_i, rst_ni)
  `BPF_ASSERT(ReportAfterLastRow, report_valid_o |-> $past(row_valid_o) && $past(row_index_o)
                                  == LastRow, clk_i, rst_ni)
  `BPF_ASSERT(ReportTag, report_valid_o |-> report_tag_o == row_tag_o, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(RowKnown, {row_valid_o, report_valid_o}, clk_i, rst_ni)

endmodule
