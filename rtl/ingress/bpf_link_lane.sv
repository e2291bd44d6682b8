// One link lane: frame acceptance, CRC and ID checks, payload writes and the slot verdict.
// The lane runs one clock behind the link pins, on registered link words and delayed strobes,
// so the window and deadline compares see exactly the clocks of the interface rules. Results
// of a completed frame wait in a register of the slot's sequence parity until its deadline,
// because the next slot's window opens before the current deadline.

`include "bpf_assert.svh"

module bpf_link_lane
  import bpf_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  bpf_word_t                  word_i,
    input  logic                       valid_i,
    input  logic                       ctrl_i,
    input  logic                       up_i,
    input  logic                       window_open_i,
    input  bpf_tag_t                   window_tag_i,
    input  logic                       window_masked_i,
    input  bpf_strobe_t                slot_start_i,
    input  bpf_strobe_t                deadline_i,
    input  logic                       requalify_i,
    input  logic                       masked_i,
    input  logic            [7:0]      qual_count_i,
    input  logic            [7:0]      err_limit_i,
    input  logic                       up_now_i,
    input  logic                       requalify_now_i,
    input  bpf_strobe_t                deadline_now_i,
    input  logic            [1:0][7:0] qual_count_now_i,
    input  logic            [1:0][7:0] err_limit_now_i,
    output logic                       write_o,
    output logic            [6:0]      write_addr_o,
    output bpf_word_t                  write_data_o,
    output logic                       verdict_valid_o,
    output bpf_tag_t                   verdict_tag_o,
    output logic                       deliver_o,
    output logic                       crc_error_o,
    output logic                       id_error_o,
    output logic                       missing_o,
    output logic                       lock_lost_o,
    output logic            [1:0]      delivered_half_o,
    output bpf_link_state_e            state_o,
    output bpf_link_state_e            state_now_o
);

  localparam logic [5:0] LastPayload = 6'(PAYLOAD_WORDS);

  // Word classes
  bpf_header_t  header;
  bpf_trailer_t trailer;
  logic         is_header;
  logic         is_trailer;
  logic         is_bad_ctrl;
  logic         is_payload;

  assign header = word_i;
  assign trailer = word_i;
  assign is_header = valid_i && ctrl_i && header.sync == SYNC_HEADER;
  assign is_trailer = valid_i && ctrl_i && trailer.sync == SYNC_TRAILER;
  assign is_bad_ctrl = valid_i && ctrl_i && !is_header && !is_trailer;
  assign is_payload = valid_i && !ctrl_i;

  // Frame in progress
  logic        frame_q;
  logic        frame_masked_q;
  logic [ 2:0] frame_seq_q;
  logic [ 5:0] count_q;
  logic [31:0] crc_q;
  logic        id_ok_q;

  logic [31:0] crc_in;
  logic [31:0] crc_out;
  logic        deadline_hit;
  logic        open_frame;
  logic        complete;
  logic        store_word;
  logic        header_ids_ok;

  assign crc_in = is_header ? 32'hFFFF_FFFF : crc_q;

  bpf_crc32_64 u_crc (
      .crc_i (crc_in),
      .data_i(word_i),
      .crc_o (crc_out)
  );

  assign deadline_hit = deadline_i.pulse && deadline_i.tag.seq == frame_seq_q;
  assign header_ids_ok = header.bx == window_tag_i.bx && header.orbit == window_tag_i.orbit &&
      header.link_id == 4'(LINK);
  assign open_frame = up_i && is_header && window_open_i;

  // Frame acceptance
  always_comb begin
    complete   = 1'b0;
    store_word = 1'b0;
    if (up_i && !is_header && frame_q && !deadline_hit) begin
      if (is_trailer && count_q == LastPayload) begin
        complete = 1'b1;
      end
      if (is_payload && count_q != LastPayload) begin
        store_word = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
      frame_masked_q <= 1'b0;
      frame_seq_q <= '0;
      count_q <= '0;
      crc_q <= '0;
      id_ok_q <= 1'b0;
    end else begin
      if (open_frame) begin
        frame_q <= 1'b1;
        frame_masked_q <= window_masked_i;
        frame_seq_q <= window_tag_i.seq;
        count_q <= '0;
        crc_q <= crc_out;
        id_ok_q <= header_ids_ok;
      end else if (store_word) begin
        count_q <= count_q + 6'd1;
        crc_q   <= crc_out;
      end else if (!up_i || (frame_q && (deadline_hit || is_header || is_trailer || is_bad_ctrl ||
                                          is_payload))) begin
        // Lost lock, a late or early trailer, a bad control word, a stray header or an extra
        // payload word all end the frame
        frame_q <= 1'b0;
      end
    end
  end

  // Completed frames by sequence parity
  logic [1:0] done_q;
  logic [1:0] crc_ok_q;
  logic [1:0] ids_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= '0;
      crc_ok_q <= '0;
      ids_ok_q <= '0;
    end else begin
      if (slot_start_i.pulse) begin
        done_q[slot_start_i.tag.seq[0]] <= 1'b0;
      end
      if (complete) begin
        done_q[frame_seq_q[0]]   <= 1'b1;
        crc_ok_q[frame_seq_q[0]] <= trailer.crc == ~crc_q;
        ids_ok_q[frame_seq_q[0]] <= id_ok_q;
      end
    end
  end

  // Payload writes. A masked link's frames are still checked for its state machine, but their
  // words stay out of the buffer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o <= 1'b0;
      write_addr_o <= '0;
    end else begin
      write_o <= store_word && !frame_masked_q;
      write_addr_o <= {frame_seq_q[0], count_q};
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_o <= word_i;
  end

  // Verdict at the deadline
  logic verdict_parity;
  logic verdict_missing;
  logic verdict_crc;
  logic verdict_id;
  logic verdict_good;
  logic verdict_deliver;
  logic active;
  logic lock_lost;

  assign verdict_parity = deadline_i.tag.seq[0];
  assign verdict_missing = !done_q[verdict_parity];
  assign verdict_crc = !verdict_missing && !crc_ok_q[verdict_parity];
  assign verdict_id = !verdict_missing && !verdict_crc && !ids_ok_q[verdict_parity];
  assign verdict_good = !verdict_missing && !verdict_crc && !verdict_id;
  assign verdict_deliver = !masked_i && active && verdict_good;

  // Verdict on the pins' clock, from the trailer the lane takes on this clock
  logic now_parity;
  logic now_complete;
  logic now_good;

  assign now_parity = deadline_now_i.tag.seq[0];
  assign now_complete = complete && frame_seq_q[0] == now_parity;
  assign now_good = now_complete ? trailer.crc == ~crc_q && id_ok_q :
      done_q[now_parity] && crc_ok_q[now_parity] && ids_ok_q[now_parity];

  bpf_link_fsm u_fsm (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .link_up_i            (up_i),
      .requalify_i          (requalify_i),
      .verdict_valid_i      (deadline_i.pulse),
      .verdict_good_i       (verdict_good),
      .qual_count_i         (qual_count_i),
      .err_limit_i          (err_limit_i),
      .link_up_ahead_i      (up_now_i),
      .requalify_ahead_i    (requalify_now_i),
      .verdict_valid_ahead_i(deadline_now_i.pulse),
      .verdict_good_ahead_i (now_good),
      .verdict_epoch_ahead_i(deadline_now_i.tag.epoch),
      .qual_count_ahead_i   (qual_count_now_i),
      .err_limit_ahead_i    (err_limit_now_i),
      .state_o              (state_o),
      .state_ahead_o        (state_now_o),
      .active_o             (active),
      .lock_lost_o          (lock_lost)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      verdict_tag_o <= '0;
      deliver_o <= 1'b0;
      crc_error_o <= 1'b0;
      id_error_o <= 1'b0;
      missing_o <= 1'b0;
      lock_lost_o <= 1'b0;
    end else begin
      verdict_valid_o <= deadline_i.pulse;
      if (deadline_i.pulse) begin
        verdict_tag_o <= deadline_i.tag;
        deliver_o <= verdict_deliver;
        crc_error_o <= !masked_i && active && verdict_crc;
        id_error_o <= !masked_i && active && verdict_id;
        missing_o <= !masked_i && (!active || verdict_missing);
        lock_lost_o <= lock_lost;
      end
    end
  end

  // Buffer halves that hold a delivered frame. A header received in the window gives up the half
  // of its slot, because the frame that follows overwrites it or is abandoned. A header on a clock
  // with the link down is not received and leaves the half alone. A masked verdict gives the half
  // up as well, so words left from before the mask stop counting.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_half_o <= '0;
    end else begin
      if (deadline_i.pulse && (masked_i || verdict_deliver)) begin
        delivered_half_o[verdict_parity] <= verdict_deliver;
      end
      if (open_frame) begin
        delivered_half_o[window_tag_i.seq[0]] <= 1'b0;
      end
    end
  end

  // Reserved fields, the slot index and the epoch are not checked
  logic unused_fields;

  assign unused_fields = ^{header.reserved, trailer.reserved, window_tag_i.slot, window_tag_i.epoch};

  // Checks
  `BPF_ASSERT(CountInRange, count_q <= LastPayload, clk_i, rst_ni)
  `BPF_ASSERT(WriteInFrame, store_word |-> frame_q, clk_i, rst_ni)
  `BPF_ASSERT(OneVerdict, $onehot({verdict_good, verdict_missing, verdict_crc, verdict_id}), clk_i,
              rst_ni)
  `BPF_ASSERT(
      HalvesApart,
      deadline_i.pulse && is_header && window_open_i |-> window_tag_i.seq[0] != verdict_parity,
      clk_i, rst_ni)
  `BPF_ASSERT(FrameTagIsWindow, open_frame |-> window_open_i, clk_i, rst_ni)
  `BPF_ASSERT(NoSlotClearOnCompletion,
              complete && slot_start_i.pulse |-> slot_start_i.tag.seq[0] != frame_seq_q[0], clk_i,
              rst_ni)
  `BPF_ASSERT_KNOWN(ControlKnown, {valid_i, ctrl_i, up_i, frame_q, write_o}, clk_i, rst_ni)

endmodule
