// Error and recovery controller: per-event error words, saturating counters and core register
// reads. A ring of eight error words is indexed by the sequence number of the event tag; an
// entry is reloaded with the timebase flags on the clock after the slot start of its sequence
// number, from a register that keeps the bc0 input off the path into the ring, the unit
// reports OR their bits into the entry of their tag, and the framer gets the entry on the clock
// after its frame strobe. Counter increments are registered once and then added, and CTRL.CLEAR
// zeroes both the counters and the registered increments, so an increment on the clear clock is
// lost. The jet and tau overflow flags of an event are held from the object stage's bank write
// until the event is sent, and counted on the same clock as EVENTS.

`include "bpf_assert.svh"

module bpf_error_ctrl
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Only the slot start, frame and out strobes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_sched_t                                        sched_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpf_tb_flags_t                                     tb_flags_i,
    input  logic                                              skip_pulse_i,
    input  logic                                              resync_pulse_i,
    input  logic                                              bc0_error_pulse_i,
    input  logic                                              running_i,
    input  logic                                              resync_active_i,
    input  logic                                              ingress_valid_i,
    input  bpf_ingress_report_t                               ingress_report_i,
    input  bpf_tag_t                                          ingress_tag_i,
    input  logic                [  num_links(BUILD)-1:0]      eb_scrub_corrected_i,
    input  bpf_link_state_e     [  num_links(BUILD)-1:0]      link_state_i,
    input  logic                                              region_valid_i,
    input  bpf_tag_t                                          region_tag_i,
    input  bpf_region_report_t  [num_regions(BUILD)-1:0]      region_report_i,
    input  logic                [num_regions(BUILD)-1:0][1:0] cb_scrub_corrected_i,
    input  logic                                              sorter_valid_i,
    input  bpf_tag_t                                          sorter_tag_i,
    input  logic                                              sorter_uncorrectable_i,
    input  logic                [    CB_CORRECTED_W-1:0]      sorter_corrected_i,
    input  logic                [                   1:0]      ob_corrected_i,
    input  logic                [                   1:0]      ob_uncorrectable_i,
    input  logic                                              event_sent_i,
    input  logic                                              jet_overflow_valid_i,
    input  logic                                              jet_overflow_i,
    input  bpf_tag_t                                          jet_overflow_tag_i,
    // Valid with the jet overflow flag, on its strobe and tag
    input  logic                                              tau_overflow_i,
    input  logic                                              clear_i,
    input  logic                                              epoch_i,
    input  logic                                              abort_apb_i,
    input  logic                                              rd_req_i,
    input  bpf_addr_t                                         rd_addr_i,
    output bpf_data_t                                         rd_data_o,
    output logic                                              rd_ack_o,
    output bpf_error_word_t                                   err_word_o,
    output logic                                              err_word_valid_o,
    output bpf_tag_t                                          err_word_tag_o
);

  localparam int unsigned NumLinks = num_links(BUILD);
  localparam int unsigned NumRegions = num_regions(BUILD);
  localparam int unsigned RingSize = 8;
  localparam int unsigned CountW = 32;
  localparam int unsigned IncW = 12;
  localparam int unsigned FlagBits = (2 * MAX_REGIONS > MAX_LINKS) ? 2 * MAX_REGIONS : MAX_LINKS;
  localparam int unsigned OverflowJet = 0;
  localparam int unsigned OverflowTau = 1;
  localparam int unsigned OverflowFlags = 2;

  typedef logic [CountW-1:0] count_t;
  typedef logic [IncW-1:0] inc_t;
  typedef logic [OverflowFlags-1:0] overflow_t;

  function automatic count_t saturating_add(count_t value, inc_t increment);
    logic [CountW:0] sum;
    sum = {1'b0, value} + (CountW + 1)'(increment);
    return sum[CountW] ? '1 : sum[CountW-1:0];
  endfunction

  function automatic inc_t ones(logic [FlagBits-1:0] bits);
    inc_t total;
    total = '0;
    for (int unsigned i = 0; i < FlagBits; i++) begin
      total = total + inc_t'(bits[i]);
    end
    return total;
  endfunction

  // Error word ring
  bpf_error_word_t [RingSize-1:0] ring_q;
  bpf_error_word_t [RingSize-1:0] ring_d;
  bpf_tag_t [RingSize-1:0] ring_tag_q;
  logic [RingSize-1:0] ring_live_q;

  logic [MAX_LINKS-1:0] link_bits;
  logic [MAX_REGIONS-1:0] overflow;

  always_comb begin
    link_bits = '0;
    link_bits[NumLinks-1:0] = '1;
    overflow = '0;
    for (int unsigned r = 0; r < NumRegions; r++) begin
      overflow[r] = region_report_i[r].overflow;
    end
  end

  // Slot start and its flags, registered. No report of an event comes on its slot start clock
  // (IngressNotOnReuse, SorterNotOnReuse), and a report on the clock after it is ORed into the
  // entry after the reload, so the reload a clock late changes no error word.
  logic start_q;
  logic [$bits(sched_i.slot_start.tag.seq)-1:0] start_seq_q;
  bpf_tb_flags_t start_flags_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_seq_q <= '0;
      start_flags_q <= '0;
    end else begin
      start_q <= sched_i.slot_start.pulse;
      if (sched_i.slot_start.pulse) begin
        start_seq_q   <= sched_i.slot_start.tag.seq;
        start_flags_q <= tb_flags_i;
      end
    end
  end

  always_comb begin
    ring_d = ring_q;

    if (start_q) begin
      ring_d[start_seq_q] = '0;
      ring_d[start_seq_q].skipped = start_flags_q.skipped;
      ring_d[start_seq_q].resync = start_flags_q.resync;
      ring_d[start_seq_q].bc0_error = start_flags_q.bc0_error;
    end

    if (ingress_valid_i) begin
      ring_d[ingress_tag_i.seq].crc |= ingress_report_i.crc & link_bits;
      ring_d[ingress_tag_i.seq].id_mismatch |= ingress_report_i.id_mismatch & link_bits;
      ring_d[ingress_tag_i.seq].missing |= ingress_report_i.missing & link_bits;
      ring_d[ingress_tag_i.seq].ecc |= ingress_report_i.ecc_uncorrectable;
    end

    if (region_valid_i) begin
      ring_d[region_tag_i.seq].overflow |= overflow;
    end

    if (sorter_valid_i) begin
      ring_d[sorter_tag_i.seq].ecc |= sorter_uncorrectable_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
      ring_tag_q <= '0;
      ring_live_q <= '0;
    end else begin
      ring_q <= ring_d;
      if (sched_i.slot_start.pulse) begin
        ring_tag_q[sched_i.slot_start.tag.seq]  <= sched_i.slot_start.tag;
        ring_live_q[sched_i.slot_start.tag.seq] <= 1'b1;
      end
    end
  end

  // Error word to the framer, including reports of the frame clock itself
  bpf_error_word_t err_word_q;
  logic err_word_valid_q;
  bpf_tag_t err_word_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_word_q <= '0;
      err_word_valid_q <= 1'b0;
      err_word_tag_q <= '0;
    end else begin
      err_word_valid_q <= sched_i.frame.pulse;
      if (sched_i.frame.pulse) begin
        err_word_q <= ring_d[sched_i.frame.tag.seq];
        err_word_tag_q <= sched_i.frame.tag;
      end
    end
  end

  assign err_word_o = err_word_q;
  assign err_word_valid_o = err_word_valid_q;
  assign err_word_tag_o = err_word_tag_q;

  // Jet and tau overflow of the event being sent. The next event's bank can be written before
  // this event's trailer, so the flags move on at the out strobe. A trailer leaves 67 clocks after
  // its out strobe and the next strobe can come a clock earlier, so the flags of the strobe before
  // are kept for that clock.
  logic overflow_held_q;
  overflow_t overflow_flag_q;
  bpf_tag_t overflow_tag_q;
  overflow_t [1:0] overflow_out_q;
  logic overflow_out_fresh_q;
  overflow_t overflow_in;
  overflow_t overflow_sent;

  assign overflow_in[OverflowJet] = jet_overflow_i;
  assign overflow_in[OverflowTau] = tau_overflow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_held_q      <= 1'b0;
      overflow_flag_q      <= '0;
      overflow_out_q       <= '0;
      overflow_out_fresh_q <= 1'b0;
    end else begin
      overflow_out_fresh_q <= sched_i.out.pulse;
      if (jet_overflow_valid_i) begin
        overflow_held_q <= 1'b1;
        overflow_flag_q <= overflow_in;
      end else if (sched_i.out.pulse) begin
        overflow_held_q <= 1'b0;
      end
      if (sched_i.out.pulse) begin
        overflow_out_q <= {overflow_out_q[0], overflow_flag_q};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (jet_overflow_valid_i) begin
      overflow_tag_q <= jet_overflow_tag_i;
    end
  end

  assign overflow_sent = overflow_out_fresh_q ? overflow_out_q[1] : overflow_out_q[0];

  // Registered increments
  logic [NumLinks-1:0][LINK_COUNTERS-1:0] link_inc_q;
  inc_t [NumRegions-1:0][NUM_KINDS-1:0][1:0] region_inc_q;
  inc_t [ECC_COUNTERS-1:0] ecc_inc_q;
  logic [TB_COUNTERS-1:0] tb_inc_q;
  overflow_t overflow_inc_q;

  logic [FlagBits-1:0] eb_scrub;
  logic [FlagBits-1:0] cb_scrub;

  always_comb begin
    eb_scrub = '0;
    eb_scrub[NumLinks-1:0] = eb_scrub_corrected_i;
    cb_scrub = '0;
    cb_scrub[2*NumRegions-1:0] = cb_scrub_corrected_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_inc_q <= '0;
      region_inc_q <= '0;
      ecc_inc_q <= '0;
      tb_inc_q <= '0;
      overflow_inc_q <= '0;
    end else if (clear_i) begin
      link_inc_q <= '0;
      region_inc_q <= '0;
      ecc_inc_q <= '0;
      tb_inc_q <= '0;
      overflow_inc_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLinks; l++) begin
        link_inc_q[l][LINK_COUNT_CRC] <= ingress_valid_i && ingress_report_i.crc[l];
        link_inc_q[l][LINK_COUNT_ID] <= ingress_valid_i && ingress_report_i.id_mismatch[l];
        link_inc_q[l][LINK_COUNT_MISSING] <= ingress_valid_i && ingress_report_i.missing[l];
        link_inc_q[l][LINK_COUNT_LOCK_LOST] <= ingress_valid_i && ingress_report_i.lock_lost[l];
      end
      for (int unsigned r = 0; r < NumRegions; r++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          region_inc_q[r][k][0] <= region_valid_i ? inc_t'(region_report_i[r].core_trunc[k]) : '0;
          region_inc_q[r][k][1] <= region_valid_i ? inc_t'(region_report_i[r].halo_drop[k]) : '0;
        end
      end
      ecc_inc_q[ECC_EB_CORRECTED] <= ones(
          eb_scrub
      ) + (ingress_valid_i ? inc_t'(ingress_report_i.ecc_corrected) : '0);
      ecc_inc_q[ECC_EB_UNCORRECTABLE] <= inc_t'(ingress_valid_i &&
                                                ingress_report_i.ecc_uncorrectable);
      ecc_inc_q[ECC_CB_CORRECTED] <= ones(
          cb_scrub
      ) + (sorter_valid_i ? inc_t'(sorter_corrected_i) : '0);
      ecc_inc_q[ECC_CB_UNCORRECTABLE] <= inc_t'(sorter_valid_i && sorter_uncorrectable_i);
      ecc_inc_q[ECC_OB_CORRECTED] <= inc_t'(ob_corrected_i);
      ecc_inc_q[ECC_OB_UNCORRECTABLE] <= inc_t'(ob_uncorrectable_i);
      tb_inc_q[TB_SKIPPED] <= skip_pulse_i;
      tb_inc_q[TB_RESYNCS] <= resync_pulse_i;
      tb_inc_q[TB_BC0_ERRORS] <= bc0_error_pulse_i;
      tb_inc_q[TB_EVENTS] <= event_sent_i;
      overflow_inc_q <= event_sent_i ? overflow_sent : '0;
    end
  end

  // Counters
  count_t [NumLinks-1:0][LINK_COUNTERS-1:0] link_count_q;
  count_t [NumRegions-1:0][NUM_KINDS-1:0][1:0] region_count_q;
  count_t [ECC_COUNTERS-1:0] ecc_count_q;
  count_t [TB_COUNTERS-1:0] tb_count_q;
  count_t [OverflowFlags-1:0] overflow_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      region_count_q <= '0;
      ecc_count_q <= '0;
      tb_count_q <= '0;
      overflow_count_q <= '0;
    end else if (clear_i) begin
      link_count_q <= '0;
      region_count_q <= '0;
      ecc_count_q <= '0;
      tb_count_q <= '0;
      overflow_count_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NumLinks; l++) begin
        for (int unsigned c = 0; c < LINK_COUNTERS; c++) begin
          link_count_q[l][c] <= saturating_add(link_count_q[l][c], inc_t'(link_inc_q[l][c]));
        end
      end
      for (int unsigned r = 0; r < NumRegions; r++) begin
        for (int unsigned k = 0; k < NUM_KINDS; k++) begin
          for (int unsigned x = 0; x < 2; x++) begin
            region_count_q[r][k][x] <=
                saturating_add(region_count_q[r][k][x], region_inc_q[r][k][x]);
          end
        end
      end
      for (int unsigned e = 0; e < ECC_COUNTERS; e++) begin
        ecc_count_q[e] <= saturating_add(ecc_count_q[e], ecc_inc_q[e]);
      end
      for (int unsigned t = 0; t < TB_COUNTERS; t++) begin
        tb_count_q[t] <= saturating_add(tb_count_q[t], inc_t'(tb_inc_q[t]));
      end
      for (int unsigned f = 0; f < OverflowFlags; f++) begin
        overflow_count_q[f] <= saturating_add(overflow_count_q[f], inc_t'(overflow_inc_q[f]));
      end
    end
  end

  // Register reads, two clocks from request to acknowledge
  logic rd_req_q;
  bpf_addr_t rd_addr_q;
  logic rd_ack_q;
  bpf_data_t rd_data_q;
  bpf_data_t rd_data;
  logic [6:0] region_word;
  logic [3:0] link_index;
  logic [3:0] region_index;

  assign link_index   = rd_addr_q[7:4];
  assign region_word  = 7'((rd_addr_q - REG_REGION_COUNT) >> 2);
  assign region_index = region_word[6:3];

  always_comb begin
    rd_data = '0;
    if (rd_addr_q == REG_CORE_STATUS) begin
      rd_data[CORE_STATUS_EPOCH] = epoch_i;
      rd_data[CORE_STATUS_RUNNING] = running_i;
      rd_data[CORE_STATUS_RESYNC] = resync_active_i;
      rd_data[CORE_STATUS_ABORT_APB] = abort_apb_i;
    end else if (rd_addr_q == REG_LINK_STATE) begin
      for (int unsigned l = 0; l < NumLinks; l++) begin
        rd_data[2*l+:2] = link_state_i[l];
      end
    end else if (rd_addr_q >= REG_LINK_COUNT && rd_addr_q < REG_LINK_COUNT_END) begin
      if (32'(link_index) < NumLinks) begin
        rd_data = link_count_q[link_index[$clog2(NumLinks)-1:0]][rd_addr_q[3:2]];
      end
    end else if (rd_addr_q >= REG_REGION_COUNT && rd_addr_q < REG_REGION_COUNT_END) begin
      if (32'(region_index) < NumRegions) begin
        rd_data =
            region_count_q[region_index[$clog2(NumRegions)-1:0]][region_word[2:1]][region_word[0]];
      end
    end else if (rd_addr_q >= REG_ECC_COUNT && rd_addr_q < REG_ECC_COUNT_END) begin
      rd_data = ecc_count_q[3'((rd_addr_q-REG_ECC_COUNT)>>2)];
    end else if (rd_addr_q >= REG_TB_COUNT && rd_addr_q < REG_TB_COUNT_END) begin
      rd_data = tb_count_q[rd_addr_q[3:2]];
    end else if (rd_addr_q == REG_JET_OVERFLOW) begin
      rd_data = overflow_count_q[OverflowJet];
    end else if (rd_addr_q == REG_TAU_OVERFLOW) begin
      rd_data = overflow_count_q[OverflowTau];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q  <= 1'b0;
      rd_addr_q <= '0;
      rd_ack_q  <= 1'b0;
      rd_data_q <= '0;
    end else begin
      rd_req_q <= rd_req_i;
      rd_ack_q <= rd_req_q;
      if (rd_req_i) begin
        rd_addr_q <= rd_addr_i;
      end
      if (rd_req_q) begin
        rd_data_q <= rd_data;
      end
    end
  end

  assign rd_data_o = rd_data_q;
  assign rd_ack_o  = rd_ack_q;

  // Assertions
  `BPF_ASSERT(
      IngressTagLive,
      ingress_valid_i |-> ring_live_q[ingress_tag_i.seq] && ring_tag_q[ingress_tag_i.seq] == ingress_tag_i,
      clk_i, rst_ni)
  `BPF_ASSERT(
      RegionTagLive,
      region_valid_i |-> ring_live_q[region_tag_i.seq] && ring_tag_q[region_tag_i.seq] == region_tag_i,
      clk_i, rst_ni)
  `BPF_ASSERT(
      SorterTagLive,
      sorter_valid_i |-> ring_live_q[sorter_tag_i.seq] && ring_tag_q[sorter_tag_i.seq] == sorter_tag_i,
      clk_i, rst_ni)
  `BPF_ASSERT(
      FrameTagLive,
      sched_i.frame.pulse |-> ring_live_q[sched_i.frame.tag.seq] && ring_tag_q[sched_i.frame.tag.seq] == sched_i.frame.tag,
      clk_i, rst_ni)
  `BPF_ASSERT(
      JetOverflowTagLive,
      jet_overflow_valid_i |-> ring_live_q[jet_overflow_tag_i.seq] && ring_tag_q[jet_overflow_tag_i.seq] == jet_overflow_tag_i,
      clk_i, rst_ni)
  `BPF_ASSERT(JetOverflowOnce, jet_overflow_valid_i |-> !overflow_held_q, clk_i, rst_ni)
  `BPF_ASSERT(JetOverflowAtOut,
              sched_i.out.pulse |-> overflow_held_q && overflow_tag_q == sched_i.out.tag, clk_i,
              rst_ni)
  `BPF_ASSERT(
      IngressNotOnReuse,
      ingress_valid_i && sched_i.slot_start.pulse |-> ingress_tag_i.seq != sched_i.slot_start.tag.seq,
      clk_i, rst_ni)
  `BPF_ASSERT(
      SorterNotOnReuse,
      sorter_valid_i && sched_i.slot_start.pulse |-> sorter_tag_i.seq != sched_i.slot_start.tag.seq,
      clk_i, rst_ni)
  `BPF_ASSERT(ReadAddressAligned, rd_req_i |-> rd_addr_i[1:0] == 2'b00, clk_i, rst_ni)
  `BPF_ASSERT(ReadRequestSpaced, rd_req_i |=> !rd_req_i, clk_i, rst_ni)
  `BPF_ASSERT(ErrorWordReserved, err_word_valid_q |-> err_word_q.reserved == '0, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(ErrorWordKnown, err_word_valid_o ? err_word_o : '0, clk_i, rst_ni)

endmodule
