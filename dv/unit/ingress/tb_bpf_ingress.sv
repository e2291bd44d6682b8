// Ingress driven by the real timebase, against a model of frame acceptance, link states,
// delivery, ECC and release built from the interface rules

module tb_bpf_ingress #(
    parameter int unsigned BUILD = bpf_pkg::BUILD_SMALL
);
  import bpf_pkg::*;
  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int NumLinks = num_links(LARGE);
  localparam int History = 512;
  localparam int Rows = PAYLOAD_WORDS;
  localparam longint Never = -1;

  typedef enum int {
    KIND_GOOD,
    KIND_CRC,
    KIND_BX,
    KIND_ORBIT,
    KIND_LINK_ID,
    KIND_LATE,
    KIND_EARLY,
    KIND_SLOW,
    KIND_TRUNCATED,
    KIND_EXTRA,
    KIND_BAD_CTRL,
    KIND_UP_LOW,
    KIND_RESTART,
    KIND_NONE,
    KIND_RANDOM
  } kind_e;

  typedef enum int {
    VERDICT_GOOD,
    VERDICT_CRC,
    VERDICT_ID,
    VERDICT_MISSING
  } verdict_e;

  // Clock, reset and ports
  logic                               clk = 1'b0;
  logic                               rst_n;
  logic                               bc0;
  logic                               ocr;
  logic                               resync_req;
  bpf_cfg_t            [         1:0] cfg;
  logic                               epoch;
  bpf_word_t           [NumLinks-1:0] link_data;
  logic                [NumLinks-1:0] link_valid;
  logic                [NumLinks-1:0] link_ctrl;
  logic                [NumLinks-1:0] link_up;
  bpf_sched_t                         sched;
  bpf_tb_flags_t                      flags;
  logic                               running;
  logic                               resync_active;
  logic                               orbit_start;
  logic                               requalify;
  logic                               skip_pulse;
  logic                               resync_pulse;
  logic                               bc0_error_pulse;
  logic                               row_valid;
  logic                [         5:0] row_index;
  bpf_word_t           [NumLinks-1:0] row_data;
  bpf_tag_t                           row_tag;
  logic                               report_valid;
  bpf_ingress_report_t                report;
  bpf_tag_t                           report_tag;
  bpf_link_state_e     [NumLinks-1:0] link_state;
  bpf_link_state_e     [NumLinks-1:0] link_state_now;
  logic                [NumLinks-1:0] scrub_corrected;

  always #1 clk = ~clk;

  bpf_timebase #(
      .BUILD(BUILD)
  ) u_timebase (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .bc0_i            (bc0),
      .ocr_i            (ocr),
      .resync_req_i     (resync_req),
      .cfg_i            (cfg),
      .epoch_i          (epoch),
      .link_state_i     (link_state_now),
      .link_up_i        (link_up),
      .sched_o          (sched),
      .flags_o          (flags),
      .running_o        (running),
      .resync_active_o  (resync_active),
      .orbit_start_o    (orbit_start),
      .requalify_o      (requalify),
      .skip_pulse_o     (skip_pulse),
      .resync_pulse_o   (resync_pulse),
      .bc0_error_pulse_o(bc0_error_pulse)
  );

  bpf_ingress #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .link_data_i      (link_data),
      .link_valid_i     (link_valid),
      .link_ctrl_i      (link_ctrl),
      .link_up_i        (link_up),
      .sched_i          (sched),
      .cfg_i            (cfg),
      .requalify_i      (requalify),
      .row_valid_o      (row_valid),
      .row_index_o      (row_index),
      .row_data_o       (row_data),
      .row_tag_o        (row_tag),
      .report_valid_o   (report_valid),
      .report_o         (report),
      .report_tag_o     (report_tag),
      .link_state_o     (link_state),
      .link_state_now_o (link_state_now),
      .scrub_corrected_o(scrub_corrected)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint now = 0;
  int unsigned reports_seen;
  int unsigned delivered_words;
  int unsigned crc_bits;
  int unsigned id_bits;
  int unsigned lock_losses;
  int debug_link = -1;

  // Main sequence controls, taken by the clock loop at the start of a clock
  event cycle_done;
  bit started;
  int reset_hold;
  bpf_cfg_t [1:0] cfg_want;
  logic epoch_want;

  task automatic expect_true(input string what, input bit ok);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("error at cycle %0d: %s", now, what);
    end
  endtask

  // Reference CRC-32, bit by bit over little-endian bytes
  function automatic logic [31:0] crc32(input bpf_word_t words[$]);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 8; b++) begin
        c = c ^ 32'(words[w][8*b+:8]);
        for (int i = 0; i < 8; i++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
      end
    end
    return ~c;
  endfunction

  // Link transmitters

  typedef struct packed {
    longint    t;
    logic      ctrl;
    bpf_word_t data;
  } tx_t;

  tx_t         tx_q            [NumLinks] [$];
  longint      busy_until      [NumLinks];
  longint      up_low_from     [NumLinks];
  longint      up_low_to       [NumLinks];
  kind_e       next_kind       [NumLinks];
  int          force_skew      [NumLinks];
  bit          silent          [NumLinks];
  kind_e       phase_kind      [NumLinks];
  int          only_parity     [NumLinks];
  int          max_skew;
  int          max_bubbles;
  int          error_percent;
  int          flip_percent;
  bit          flip_every_word;
  int unsigned most_corrected;

  // Verdict the generator meant, for frames sent at their planned clock
  verdict_e    intended        [longint];
  int unsigned cross_checks;

  function automatic kind_e draw_kind();
    int r;
    r = $urandom_range(99);
    if (r >= error_percent) return KIND_GOOD;
    return kind_e'($urandom_range(KIND_NONE));
  endfunction

  function automatic bpf_word_t random_payload();
    bpf_word_t w;
    w = {$urandom, $urandom};
    w[63] = $urandom_range(9) != 0;
    return w;
  endfunction

  task automatic plan_frame(input int l, input longint n, input bpf_tag_t tag);
    kind_e kind;
    bpf_header_t header;
    bpf_trailer_t trailer;
    bpf_word_t words[$];
    bit ctrl[$];
    bpf_word_t crc_words[$];
    int skew;
    int bubbles;
    int payloads;
    longint t;
    longint start;
    int late;
    verdict_e want;

    kind = next_kind[l] != KIND_RANDOM ? next_kind[l] : phase_kind[l];
    next_kind[l] = KIND_RANDOM;
    if (kind == KIND_RANDOM) kind = draw_kind();
    if (only_parity[l] >= 0 && tag.seq[0] != only_parity[l][0]) kind = KIND_NONE;
    silent[l] = kind == KIND_NONE;
    if (kind == KIND_NONE) begin
      intended[n*16+l] = VERDICT_MISSING;
      return;
    end

    skew = force_skew[l] >= 0 ? force_skew[l] : $urandom_range(max_skew);
    force_skew[l] = -1;
    if (kind == KIND_LATE) skew = DESKEW_WORDS + 1 + $urandom_range(3);
    if (kind == KIND_RESTART && skew > 5) skew = 5;

    header.sync = SYNC_HEADER;
    header.bx = tag.bx;
    header.orbit = tag.orbit;
    header.link_id = 4'(l);
    header.reserved = 8'($urandom);
    case (kind)
      KIND_BX: header.bx = tag.bx ^ (12'd1 << $urandom_range(11));
      KIND_ORBIT: header.orbit = tag.orbit ^ (24'd1 << $urandom_range(23));
      KIND_LINK_ID: header.link_id = 4'(l) ^ 4'(1 + $urandom_range(14));
      default: ;
    endcase

    payloads = Rows;
    if (kind == KIND_TRUNCATED) payloads = Rows - 1;
    if (kind == KIND_EXTRA) payloads = Rows + 1;

    if (kind == KIND_RESTART) begin
      words.push_back(header);
      ctrl.push_back(1'b1);
      words.push_back(random_payload());
      ctrl.push_back(1'b0);
      words.push_back(random_payload());
      ctrl.push_back(1'b0);
    end
    words.push_back(header);
    ctrl.push_back(1'b1);
    crc_words.push_back(header);
    for (int i = 0; i < payloads; i++) begin
      bpf_word_t p;
      p = random_payload();
      words.push_back(p);
      ctrl.push_back(1'b0);
      if (i < Rows) crc_words.push_back(p);
    end
    trailer.sync = SYNC_TRAILER;
    trailer.reserved = 16'($urandom);
    trailer.crc = crc32(crc_words);
    words.push_back(trailer);
    ctrl.push_back(1'b1);

    if (kind == KIND_CRC) begin
      int index;
      index = $urandom_range(words.size() - 1);
      if (index == 0 || index == words.size() - 1) begin
        int position;
        position = $urandom_range(31);
        words[words.size()-1][position] = !words[words.size()-1][position];
      end else begin
        int position;
        position = $urandom_range(63);
        words[index][position] = !words[index][position];
      end
    end
    if (kind == KIND_BAD_CTRL) begin
      int index;
      bpf_word_t bad;
      index = 1 + $urandom_range(words.size() - 2);
      bad   = {$urandom, $urandom};
      if (bad[63:48] == SYNC_HEADER || bad[63:48] == SYNC_TRAILER) bad[63:48] = 16'h1234;
      words.insert(index, bad);
      ctrl.insert(index, 1'b1);
    end

    // Start clock, later when the previous frame is still being sent
    start = n + skew;
    if (kind == KIND_EARLY) start = n + SLOT_CLOCKS - 1;
    if (start <= busy_until[l]) start = busy_until[l] + 1;
    if (kind == KIND_EARLY ? start > n + SLOT_CLOCKS - 1 : start > n + 20) begin
      // A link this far behind drops the frame and catches up. An early frame pushed later
      // would open the next slot's window, so it is dropped too.
      intended[n*16+l] = VERDICT_MISSING;
      return;
    end
    late = int'(start - n);

    // Bubbles within what is left of the deskew budget, or one more for a slow frame
    bubbles = $urandom_range(max_bubbles);
    if (kind == KIND_RESTART) begin
      if (bubbles > 5 - late) bubbles = 5 - late;
    end else if (bubbles > DESKEW_WORDS - late) begin
      bubbles = DESKEW_WORDS - late;
    end
    if (kind == KIND_SLOW) bubbles = DESKEW_WORDS + 1 - late;
    if (bubbles < 0) bubbles = 0;
    begin
      int gaps[$];
      int first_gap;
      for (int i = 0; i < words.size(); i++) gaps.push_back(0);
      first_gap = kind == KIND_RESTART ? 4 : 1;
      for (int b = 0; b < bubbles; b++) begin
        int position;
        position = first_gap + $urandom_range(words.size() - 1 - first_gap);
        gaps[position] = gaps[position] + 1;
      end
      t = start;
      for (int i = 0; i < words.size(); i++) begin
        t += gaps[i];
        tx_q[l].push_back('{t: t, ctrl: ctrl[i], data: words[i]});
        t++;
      end
      busy_until[l] = t - 1;
    end
    if (kind == KIND_UP_LOW) begin
      up_low_from[l] = start + 1 + $urandom_range(busy_until[l] - start - 1);
      up_low_to[l]   = up_low_from[l] + $urandom_range(2);
      if (up_low_to[l] > busy_until[l]) up_low_to[l] = busy_until[l];
    end

    case (kind)
      KIND_GOOD, KIND_RESTART: want = VERDICT_GOOD;
      KIND_CRC: want = VERDICT_CRC;
      KIND_BX, KIND_ORBIT, KIND_LINK_ID: want = VERDICT_ID;
      default: want = VERDICT_MISSING;
    endcase
    if (kind != KIND_UP_LOW && up_low_to[l] >= start && up_low_from[l] <= busy_until[l]) begin
      want = VERDICT_MISSING;
    end
    if (late > DESKEW_WORDS || (kind == KIND_RESTART && late + 3 > DESKEW_WORDS)) begin
      want = VERDICT_MISSING;
    end
    intended[n*16+l] = want;
    if (debug_link == l) begin
      $display("debug plan %0d link %0d slot %0d kind %s skew %0d bubbles %0d start %0d end %0d",
               now, l, tag.slot, kind.name(), skew, bubbles, start, busy_until[l]);
    end
  endtask

  // Holds a link down; frames already planned on it lose their intended verdict
  task automatic force_link_down(input int l, input longint from, input longint to);
    up_low_from[l] = from;
    up_low_to[l]   = to;
    for (longint n = now - 2 * SLOT_CLOCKS; n <= now; n++) begin
      if (intended.exists(n * 16 + l)) intended.delete(n * 16 + l);
    end
  endtask

  // Model

  logic            h_valid           [NumLinks] [History];
  logic            h_ctrl            [NumLinks] [History];
  bpf_word_t       h_data            [NumLinks] [History];
  logic            h_up              [NumLinks] [History];
  bpf_link_state_e m_state           [NumLinks];
  int              m_count           [NumLinks];
  bpf_link_state_e state_hist        [NumLinks] [      4];
  longint          model_since;
  bit              m_resync;
  bit              m_half            [NumLinks] [      2];
  bit              half_hist         [NumLinks] [      2] [2];
  int              resync_first_flag;
  bit              resync_seen;

  class event_c;
    longint n;
    longint w;
    bpf_tag_t tag;
    bit deliver[NumLinks];
    verdict_e verdict[NumLinks];
    bit crc[NumLinks];
    bit id[NumLinks];
    bit missing[NumLinks];
    bit lock_lost[NumLinks];
    bit silent[NumLinks];
    bpf_word_t payload[NumLinks][Rows];
    int flip[NumLinks][Rows];  // 0 none, 1 single, 2 double, 3 single fixed by the scrubber
  endclass

  event_c events[$];

  // Frame of slot k on link l, found from the words received from N(k) to W(k) - 1
  function automatic verdict_e judge(input int l, input event_c e);
    longint h;
    int count;
    bit done;
    bpf_header_t header;
    bpf_trailer_t trailer;
    bpf_word_t crc_words[$];

    h = Never;
    for (longint t = e.n; t <= e.n + DESKEW_WORDS; t++) begin
      if (h_valid[l][t%History] && h_ctrl[l][t%History] &&
          h_data[l][t%History][63:48] == SYNC_HEADER) begin
        h = t;
      end
    end
    if (h == Never || !h_up[l][h%History]) return VERDICT_MISSING;
    header = h_data[l][h%History];
    crc_words.push_back(header);
    count = 0;
    done  = 0;
    for (longint t = h + 1; t < e.w && !done; t++) begin
      int i;
      i = int'(t % History);
      if (!h_up[l][i]) return VERDICT_MISSING;
      if (h_valid[l][i]) begin
        if (h_ctrl[l][i]) begin
          if (h_data[l][i][63:48] != SYNC_TRAILER || count != Rows) return VERDICT_MISSING;
          trailer = h_data[l][i];
          done = 1;
        end else begin
          if (count == Rows) return VERDICT_MISSING;
          e.payload[l][count] = h_data[l][i];
          crc_words.push_back(h_data[l][i]);
          count++;
        end
      end
    end
    if (!done) return VERDICT_MISSING;
    if (trailer.crc != crc32(crc_words)) return VERDICT_CRC;
    if (header.bx != e.tag.bx || header.orbit != e.tag.orbit || header.link_id != 4'(l)) begin
      return VERDICT_ID;
    end
    return VERDICT_GOOD;
  endfunction

  function automatic void model_reset();
    foreach (m_state[l]) begin
      m_state[l] = LINK_DOWN;
      m_count[l] = 0;
      for (int d = 0; d < 4; d++) state_hist[l][d] = LINK_DOWN;
    end
    events.delete();
    model_since = now;
    m_resync = 0;
    foreach (m_half[l, h]) begin
      m_half[l][h] = 0;
      half_hist[l][h] = '{0, 0};
    end
  endfunction

  // Buffer halves that hold a delivered frame: a header received in a slot's window (link up) gives
  // up the half of its sequence parity, a masked verdict gives it up too, and a delivering verdict
  // takes it
  task automatic model_headers();
    event_c open;
    open = null;
    foreach (events[e])
      if (now >= events[e].n && now <= events[e].n + DESKEW_WORDS) open = events[e];
    if (open == null) return;
    for (int l = 0; l < NumLinks; l++) begin
      if (link_up[l] && link_valid[l] && link_ctrl[l] && link_data[l][63:48] == SYNC_HEADER) begin
        m_half[l][open.tag.seq[0]] = 0;
      end
    end
  endtask

  // Link states and verdicts of one clock
  task automatic model_clock();
    event_c due;
    due = null;
    foreach (events[e]) if (events[e].w == now) due = events[e];

    for (int l = 0; l < NumLinks; l++) begin
      bit up;
      bit active_before;
      bit masked;
      verdict_e v;
      int qual_target;
      int err_target;

      up = link_up[l];
      active_before = 0;
      if (due != null) begin
        bpf_cfg_t c;
        c = cfg[due.tag.epoch];
        masked = c.link_mask[l];
        qual_target = c.qual_count == 0 ? 1 : int'(c.qual_count);
        err_target = c.err_limit == 0 ? 1 : int'(c.err_limit);
        v = judge(l, due);
        due.verdict[l] = v;
        if (debug_link == l)
          $display(
              "debug %0d link %0d slot %0d verdict %s state %s",
              now,
              l,
              due.tag.slot,
              v.name(),
              m_state[l].name()
          );
        due.lock_lost[l] = 0;
        if (intended.exists(due.n * 16 + l)) begin
          cross_checks++;
          expect_true($sformatf(
                      "link %0d slot %0d judged %s, sent as %s",
                      l,
                      due.tag.slot,
                      v.name(),
                      intended[due.n*16+l].name()
                      ), v == intended[due.n*16+l]);
          intended.delete(due.n * 16 + l);
        end
      end

      if (!up) begin
        m_state[l] = LINK_DOWN;
        m_count[l] = 0;
      end else if (m_state[l] == LINK_DOWN) begin
        m_state[l] = LINK_HUNTING;
      end else begin
        active_before = m_state[l] == LINK_ACTIVE;
        if (due != null) begin
          case (m_state[l])
            LINK_HUNTING:
            if (v == VERDICT_GOOD) begin
              m_count[l] = 1;
              m_state[l] = LINK_QUALIFYING;
            end
            LINK_QUALIFYING:
            if (v == VERDICT_GOOD) m_count[l]++;
            else begin
              m_state[l] = LINK_HUNTING;
              m_count[l] = 0;
            end
            LINK_ACTIVE:
            if (v == VERDICT_GOOD) m_count[l] = 0;
            else begin
              m_count[l]++;
              if (m_count[l] >= err_target) begin
                m_state[l] = LINK_HUNTING;
                m_count[l] = 0;
                due.lock_lost[l] = 1;
              end
            end
            default: ;
          endcase
          if (m_state[l] == LINK_QUALIFYING && m_count[l] >= qual_target) begin
            m_state[l] = LINK_ACTIVE;
            m_count[l] = 0;
          end
        end
        if (requalify && m_state[l] != LINK_HUNTING) begin
          m_state[l] = LINK_HUNTING;
          m_count[l] = 0;
        end
      end

      if (due != null) begin
        due.deliver[l] = !masked && active_before && v == VERDICT_GOOD;
        if (masked || due.deliver[l]) m_half[l][due.tag.seq[0]] = due.deliver[l];
        due.missing[l] = !masked && (!active_before || v == VERDICT_MISSING);
        due.crc[l] = !masked && active_before && v == VERDICT_CRC;
        due.id[l] = !masked && active_before && v == VERDICT_ID;
      end

      for (int d = 3; d > 0; d--) state_hist[l][d] = state_hist[l][d-1];
      state_hist[l][0] = m_state[l];
    end
  endtask

  // ECC fault injection

  typedef struct {
    int addr;
    int bit_index;
  } flip_t;

  flip_t flips[NumLinks][$];
  event flip_go;
  int outstanding_singles[NumLinks];
  int unsigned single_flips;
  int unsigned double_flips;
  int unsigned scrub_flips;
  int unsigned scrub_pulses;

  logic [1:0] dut_half[NumLinks];

  for (genvar g = 0; g < NumLinks; g++) begin : g_flip
    assign dut_half[g] = u_dut.g_link[g].delivered_half;

    always @(flip_go) begin
      while (flips[g].size() > 0) begin
        flip_t f;
        f = flips[g].pop_front();
        u_dut.g_link[g].u_buffer.u_ecc_ram.flip_bit(f.addr, f.bit_index);
      end
    end
  end

  // Random flips into the words of an event, just before its release reads start
  task automatic inject_flips(input event_c e);
    for (int l = 0; l < NumLinks; l++) begin
      for (int r = 0; r < Rows; r++) begin
        if (flip_every_word || $urandom_range(999) < flip_percent * 10 / Rows) begin
          int first;
          int second;
          int addr;
          addr  = {e.tag.seq[0], 6'(r)};
          first = $urandom_range(ECC_WORD_W - 1);
          flips[l].push_back('{addr: addr, bit_index: first});
          if (!flip_every_word && $urandom_range(2) == 0) begin
            second = (first + 1 + $urandom_range(ECC_WORD_W - 2)) % ECC_WORD_W;
            flips[l].push_back('{addr: addr, bit_index: second});
            e.flip[l][r] = 2;
            double_flips++;
          end else begin
            e.flip[l][r] = 1;
            if (!e.deliver[l] && m_half[l][e.tag.seq[0]]) outstanding_singles[l]++;
            single_flips++;
          end
        end
      end
    end
    ->flip_go;
  endtask

  // A flip at the address the scrubber of link 0 reads on this clock, in an event not yet
  // released; the scrubber must correct it before the release reads the row
  bit scrub_test;
  longint scrub_pulse_by;
  int unsigned scrub_pulses_link0;
  int unsigned scrub_pulses_by_link[NumLinks];
  int unsigned scrub_pulses_at_flip;

  task automatic scrub_probe();
    logic [6:0] addr;
    if (!scrub_test || scrub_flips >= 4) return;
    if (!u_dut.g_link[0].u_buffer.u_ecc_ram.scrub_read) return;
    addr = u_dut.g_link[0].u_buffer.u_ecc_ram.scrub_addr_q;
    // A word the lane is about to replace is the previous frame's, and the race probe covers it
    if (u_dut.g_link[0].write && u_dut.g_link[0].write_addr == addr) return;
    if (u_dut.g_link[0].u_lane.store_word &&
        {u_dut.g_link[0].u_lane.frame_seq_q[0], u_dut.g_link[0].u_lane.count_q} == addr) begin
      return;
    end
    for (int i = 0; i + 1 < events.size(); i++) begin
      event_c e;
      e = events[i];
      if ((now == e.w || now == e.w + 1) && e.deliver[0] && events[i+1].silent[0] &&
          addr[6] == e.tag.seq[0] &&
          addr[5:0] >= 6'd8 && addr[5:0] < 6'(Rows) && e.flip[0][addr[5:0]] == 0) begin
        flips[0].push_back('{addr: addr, bit_index: $urandom_range(ECC_WORD_W - 1)});
        e.flip[0][addr[5:0]] = 3;
        scrub_flips++;
        outstanding_singles[0]++;
        scrub_pulse_by = now + 8;
        scrub_pulses_at_flip = scrub_pulses_link0;
        if (debug_link == 0) $display("debug scrub flip %0d addr %h event w %0d", now, addr, e.w);
        ->flip_go;
      end
    end
  endtask

  // A flip at the location the scrubber of link 1 reads while the lane writes it on this or the
  // next clock: the live write must win, so no write-back may follow
  int unsigned race_flips;

  task automatic race_probe();
    logic [6:0] addr;
    bit hit;
    if (NumLinks < 2 || !u_dut.g_link[1].u_buffer.u_ecc_ram.scrub_read) return;
    addr = u_dut.g_link[1].u_buffer.u_ecc_ram.scrub_addr_q;
    hit  = u_dut.g_link[1].write && u_dut.g_link[1].write_addr == addr;
    if (u_dut.g_link[1].u_lane.store_word &&
        {u_dut.g_link[1].u_lane.frame_seq_q[0], u_dut.g_link[1].u_lane.count_q} == addr) begin
      hit = 1;
    end
    if (!hit) return;
    // The old word is not part of a delivered frame, so the scrub read must not count it
    flips[1].push_back('{addr: addr, bit_index: $urandom_range(ECC_WORD_W - 1)});
    race_flips++;
    ->flip_go;
  endtask

  // Resynchronization flag: from the clock it is performed until no unmasked link with link_up
  // high is hunting or qualifying, on the link states of this very clock
  task automatic check_resync();
    bit busy;
    bit resync_now;
    busy = 0;
    for (int l = 0; l < NumLinks; l++) begin
      if (!cfg[epoch].link_mask[l] && link_up[l] &&
          (m_state[l] == LINK_HUNTING || m_state[l] == LINK_QUALIFYING)) begin
        busy = 1;
      end
    end
    resync_now = (requalify || m_resync) && busy;
    expect_true($sformatf("resync_active %b want %b", resync_active, m_resync),
                resync_active == m_resync);
    if (requalify) resync_seen = 1;
    if (sched.slot_start.pulse) begin
      expect_true(
          $sformatf(
          "slot %0d resync flag %b want %b", sched.slot_start.tag.slot, flags.resync, resync_now),
          flags.resync == resync_now);
      if (resync_seen && resync_first_flag < 0) resync_first_flag = int'(flags.resync);
    end
    m_resync = resync_now;
  endtask

  // Output checks

  task automatic check_outputs();
    event_c row_event;
    event_c report_event;

    row_event = null;
    report_event = null;
    foreach (events[i]) begin
      if (now >= events[i].w + T_ROW0 && now < events[i].w + T_ROW0 + Rows) row_event = events[i];
      if (now == events[i].w + T_ROW0 + Rows) report_event = events[i];
    end

    expect_true($sformatf("row_valid %b", row_valid), row_valid == (row_event != null));
    if (row_event != null && row_valid) begin
      int r;
      r = int'(now - row_event.w - T_ROW0);
      expect_true($sformatf("row index %0d want %0d", row_index, r), row_index == 6'(r));
      expect_true($sformatf("row tag %h want %h", row_tag, row_event.tag),
                  row_tag == row_event.tag);
      for (int l = 0; l < NumLinks; l++) begin
        bpf_word_t want;
        want = row_event.payload[l][r];
        if (!row_event.deliver[l] || row_event.flip[l][r] == 2 || !want[63]) want = '0;
        expect_true(
            $sformatf(
            "slot %0d row %0d link %0d data %h want %h", row_event.tag.slot, r, l, row_data[l], want
            ), row_data[l] == want);
      end
    end

    expect_true($sformatf("report_valid %b", report_valid), report_valid == (report_event != null));
    if (report_event != null && report_valid) begin
      bpf_ingress_report_t want;
      int corrected;
      want = '0;
      corrected = 0;
      for (int l = 0; l < NumLinks; l++) begin
        want.crc[l] = report_event.crc[l];
        want.id_mismatch[l] = report_event.id[l];
        want.missing[l] = report_event.missing[l];
        want.lock_lost[l] = report_event.lock_lost[l];
        if (report_event.deliver[l]) begin
          for (int r = 0; r < Rows; r++) begin
            if (report_event.flip[l][r] == 1) corrected++;
            if (report_event.flip[l][r] == 2) want.ecc_uncorrectable = 1'b1;
          end
        end
      end
      want.ecc_corrected = EB_CORRECTED_W'(corrected);
      expect_true($sformatf("slot %0d report %h want %h", report_event.tag.slot, report, want),
                  report == want);
      expect_true("report tag", report_tag == report_event.tag);
      reports_seen++;
      if (corrected > most_corrected) most_corrected = corrected;
      for (int l = 0; l < NumLinks; l++) begin
        if (report_event.deliver[l]) delivered_words += Rows;
        if (report_event.crc[l]) crc_bits++;
        if (report_event.id[l]) id_bits++;
        if (report_event.lock_lost[l]) lock_losses++;
      end
    end

    if (now >= model_since + 3) begin
      for (int l = 0; l < NumLinks; l++) begin
        expect_true($sformatf(
                    "link %0d state %s want %s", l, link_state[l].name(), state_hist[l][2].name()),
                    link_state[l] == state_hist[l][2]);
      end
    end
    for (int l = 0; l < NumLinks; l++) begin
      expect_true($sformatf(
                  "link %0d state now %s want %s", l, link_state_now[l].name(), m_state[l].name()),
                  link_state_now[l] == m_state[l]);
    end
    check_resync();

    // The lane's halves run two clocks behind the pins
    for (int l = 0; l < NumLinks; l++) begin
      for (int h = 0; h < 2; h++) begin
        expect_true(
            $sformatf(
            "link %0d half %0d delivered %b want %b", l, h, dut_half[l][h], half_hist[l][h][1]),
            dut_half[l][h] == half_hist[l][h][1]);
      end
    end

    for (int l = 0; l < NumLinks; l++) begin
      if (scrub_corrected[l]) begin
        scrub_pulses++;
        if (l == 0) scrub_pulses_link0++;
        scrub_pulses_by_link[l]++;
        outstanding_singles[l]--;
        expect_true($sformatf("scrub correction on link %0d without a flipped word", l),
                    outstanding_singles[l] >= 0);
      end
    end
    if (scrub_pulse_by == now) begin
      expect_true("scrubber corrected the flipped word in time",
                  scrub_pulses_link0 > scrub_pulses_at_flip);
    end
  endtask

  // Clock loop

  longint next_bc0;
  longint last_bc0;
  longint resync_at;
  bit phase_known;
  int unsigned slots_seen;

  task automatic cycle();
    @(posedge clk);
    #0.1;
    now++;

    // Core reset: links keep sending what they had queued, nothing is modelled
    if (reset_hold > 0) begin
      rst_n = 1'b0;
      bc0 = 1'b0;
      resync_req = 1'b0;
      reset_hold--;
      for (int l = 0; l < NumLinks; l++) begin
        while (tx_q[l].size() > 0 && tx_q[l][0].t <= now) void'(tx_q[l].pop_front());
      end
      foreach (flips[l]) flips[l].delete();
      foreach (outstanding_singles[l]) outstanding_singles[l] = 0;
      return;
    end
    if (!rst_n) begin
      rst_n = 1'b1;
      model_reset();
    end

    cfg   = cfg_want;
    epoch = epoch_want;
    bc0   = now == next_bc0;
    if (bc0) begin
      last_bc0 = now;
      next_bc0 += ORBIT_CLOCKS;
    end
    ocr = 1'b0;
    resync_req = now == resync_at;
    #0.1;

    // New slot: record it and plan every link's frame
    if (rst_n && sched.slot_start.pulse) begin
      event_c e;
      e = new();
      e.n = now;
      e.w = now + DEADLINE_OFFSET;
      e.tag = sched.slot_start.tag;
      foreach (e.flip[l, r]) e.flip[l][r] = 0;
      events.push_back(e);
      slots_seen++;
      if (phase_known) begin
        expect_true("slot start at F + 66k",
                    now - last_bc0 == longint'(cfg[0].frame_offset) + SLOT_CLOCKS * e.tag.slot);
      end
      for (int l = 0; l < NumLinks; l++) begin
        plan_frame(l, now, e.tag);
        e.silent[l] = silent[l];
      end
    end

    // Link words of this clock
    for (int l = 0; l < NumLinks; l++) begin
      link_up[l] = !(now >= up_low_from[l] && now <= up_low_to[l]);
      if (tx_q[l].size() > 0 && tx_q[l][0].t == now) begin
        tx_t x;
        x = tx_q[l].pop_front();
        link_valid[l] = 1'b1;
        link_ctrl[l] = x.ctrl;
        link_data[l] = x.data;
      end else begin
        link_valid[l] = 1'b0;
        link_ctrl[l]  = 1'($urandom);
        link_data[l]  = {$urandom, 16'hBC5A, 16'($urandom)};
      end
      h_valid[l][now%History] = link_valid[l];
      h_ctrl[l][now%History] = link_ctrl[l];
      h_data[l][now%History] = link_data[l];
      h_up[l][now%History] = link_up[l];
    end
    #0.1;

    if (rst_n) begin
      model_headers();
      model_clock();
      check_outputs();
      foreach (m_half[l, h]) begin
        half_hist[l][h][1] = half_hist[l][h][0];
        half_hist[l][h][0] = m_half[l][h];
      end
      foreach (events[i]) if (events[i].w + T_RELEASE == now) inject_flips(events[i]);
      scrub_probe();
      race_probe();
    end
    while (events.size() > 0 && events[0].w + T_ROW0 + Rows < now) void'(events.pop_front());
  endtask

  // The clock loop is one process, so its tasks are expanded once
  initial begin
    wait (started);
    forever begin
      cycle();
      ->cycle_done;
    end
  end

  task automatic run_slots(input int slots);
    int target;
    target = slots_seen + slots;
    while (slots_seen < target) @(cycle_done);
  endtask

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(cycle_done);
  endtask

  function automatic void set_all_kinds(input kind_e kind);
    foreach (phase_kind[l]) phase_kind[l] = kind;
  endfunction

  task automatic expect_states(input string what, input bpf_link_state_e want[NumLinks]);
    for (int l = 0; l < NumLinks; l++) begin
      expect_true($sformatf("%s: link %0d %s want %s", what, l, link_state[l].name(), want[l].name()
                  ), link_state[l] == want[l]);
    end
  endtask

  `include "tb_bpf_ingress_cut.svh"
  `include "tb_bpf_ingress_unread.svh"

  // Watchdog
  initial begin
    #(2 * 400_000);
    $display("FAIL ingress (watchdog)");
    $fatal(1, "watchdog");
  end

  initial begin
    bpf_link_state_e want_states[NumLinks];
    logic [31:0] check_value;
    bpf_word_t ascii[$];

    void'($value$plusargs("debug_link=%d", debug_link));

    // CRC reference against the zlib check value of "12345678"
    ascii.push_back(64'h3837_3635_3433_3231);
    check_value = crc32(ascii);
    expect_true($sformatf("reference crc %h", check_value), check_value == 32'h9AE0_DAAF);

    rst_n = 1'b0;
    bc0 = 1'b0;
    ocr = 1'b0;
    resync_req = 1'b0;
    epoch_want = 1'b0;
    cfg_want[0] = CFG_RESET;
    cfg_want[0].frame_offset = 7'd9;
    cfg_want[0].bx_offset = 12'd3500;
    cfg_want[0].qual_count = 8'd2;
    cfg_want[0].err_limit = 8'd3;
    cfg_want[1] = cfg_want[0];
    cfg_want[1].qual_count = 8'd0;
    cfg_want[1].err_limit = 8'd0;
    cfg_want[1].link_mask[NumLinks-1] = 1'b1;
    link_valid = '0;
    link_ctrl = '0;
    link_data = '0;
    link_up = '1;
    for (int l = 0; l < NumLinks; l++) begin
      busy_until[l] = Never;
      up_low_from[l] = Never;
      up_low_to[l] = Never;
      next_kind[l] = KIND_RANDOM;
      force_skew[l] = -1;
      phase_kind[l] = KIND_GOOD;
      only_parity[l] = -1;
      outstanding_singles[l] = 0;
      scrub_pulses_by_link[l] = 0;
    end
    max_skew = DESKEW_WORDS;
    max_bubbles = 0;
    error_percent = 0;
    flip_percent = 0;
    flip_every_word = 0;
    most_corrected = 0;
    scrub_test = 0;
    scrub_pulse_by = Never;
    resync_at = Never;
    resync_first_flag = -1;
    phase_known = 1;
    model_reset();
    cfg   = cfg_want;
    epoch = epoch_want;
    repeat (3) @(posedge clk);
    next_bc0 = now + 100;
    started  = 1;
    if ($test$plusargs("cut_frame")) cut_frame_scrub();
    if ($test$plusargs("unread_words")) unread_flips();

    // Hunting, qualifying, active: skew 0 to 8 on every link
    run_slots(1);
    foreach (want_states[l]) want_states[l] = LINK_HUNTING;
    run_cycles(DEADLINE_OFFSET);
    expect_states("hunting before the first verdict", want_states);
    run_cycles(2);
    foreach (want_states[l]) want_states[l] = LINK_QUALIFYING;
    expect_states("qualifying after one good frame", want_states);
    run_slots(2);
    run_cycles(DEADLINE_OFFSET - SLOT_CLOCKS + 2);
    foreach (want_states[l]) want_states[l] = LINK_ACTIVE;
    expect_states("active after QUAL_COUNT good frames", want_states);
    run_slots(10);

    // Skew plus bubbles up to 8
    max_bubbles = DESKEW_WORDS;
    run_slots(20);

    // Skew 8 and one bubble: the trailer misses the deadline
    next_kind[1]  = KIND_SLOW;
    force_skew[1] = DESKEW_WORDS;
    run_slots(3);
    next_kind[2] = KIND_SLOW;
    run_slots(3);

    // Bubbles in consecutive frames push the next headers later
    max_skew = 2;
    max_bubbles = 7;
    run_slots(12);
    max_skew = DESKEW_WORDS;
    max_bubbles = 3;
    run_slots(3);

    // One bad frame at a time on one link
    foreach (want_states[l]) want_states[l] = LINK_ACTIVE;
    for (int k = KIND_CRC; k <= KIND_RESTART; k++) begin
      next_kind[k%NumLinks] = kind_e'(k);
      run_slots(4);
    end
    run_slots(4);
    expect_states("active after single errors", want_states);

    // ERR_LIMIT bad verdicts in a row: lock lost, hunting, then qualifying again
    phase_kind[2] = KIND_CRC;
    run_slots(3);
    phase_kind[2] = KIND_GOOD;
    run_slots(1);
    run_cycles(DEADLINE_OFFSET - SLOT_CLOCKS + 3);
    expect_true("link 2 lost lock",
                link_state[2] == LINK_HUNTING || link_state[2] == LINK_QUALIFYING);
    run_slots(4);
    expect_true("link 2 back to active", link_state[2] == LINK_ACTIVE);

    // link_up low for several slots, then recovery
    force_link_down(3, now + 30, now + 200);
    run_slots(3);
    expect_true("link 3 down", link_state[3] == LINK_DOWN);
    run_slots(6);

    // Masked links get no error bits and no data, and their state machine keeps running. The
    // mask comes and goes with an epoch, because a bank never changes under its own events.
    cfg_want[1] = cfg_want[0];
    cfg_want[1].link_mask[0] = 1'b1;
    epoch_want = 1'b1;
    phase_kind[0] = KIND_RANDOM;
    error_percent = 50;
    run_slots(10);
    phase_kind[0] = KIND_GOOD;
    error_percent = 0;
    run_slots(4);
    epoch_want = 1'b0;
    run_slots(4);

    // Epoch 1: QUAL_COUNT and ERR_LIMIT of 0 act as 1, last link masked
    cfg_want[1] = cfg_want[0];
    cfg_want[1].qual_count = 8'd0;
    cfg_want[1].err_limit = 8'd0;
    cfg_want[1].link_mask[NumLinks-1] = 1'b1;
    epoch_want = 1'b1;
    phase_kind[1] = KIND_RANDOM;
    error_percent = 30;
    run_slots(15);

    // bc0 late by 5, 6 and 7 with QUAL_COUNT 1 and good frames. The last old-phase verdict, 15
    // clocks after the nominal bc0, makes every link active again, and the first new slot starts
    // 9 clocks after the late bc0, so only the shift of 5 leaves the flag on that slot.
    phase_kind[1] = KIND_GOOD;
    error_percent = 0;
    run_slots(4);
    for (int shift = 5; shift <= 7; shift++) begin
      resync_first_flag = -1;
      resync_seen = 0;
      next_bc0 += shift;
      run_cycles(int'(next_bc0 - now) + 2 * SLOT_CLOCKS);
      expect_true($sformatf("bc0 late by %0d: first slot resync flag %0d", shift, resync_first_flag
                  ), resync_first_flag == int'(shift < 6));
      run_slots(3);
    end
    epoch_want = 1'b0;
    phase_kind[1] = KIND_GOOD;
    error_percent = 0;
    run_slots(6);

    // Single-bit and double-bit flips in the event buffers
    flip_percent = 30;
    run_slots(30);
    flip_percent = 0;
    run_slots(3);

    // A single-bit flip in every word of a few events, more corrections than 255
    flip_every_word = 1;
    run_slots(4);
    flip_every_word = 0;
    run_slots(3);
    expect_true($sformatf("%0d corrections in one report", most_corrected), most_corrected > 255);

    // Scrubber: link 0 sends every other slot so its write port is free after each frame
    only_parity[0] = 0;
    scrub_test = 1;
    cfg_want[0].err_limit = 8'd4;
    run_slots(80);
    scrub_test = 0;
    only_parity[0] = -1;
    cfg_want[0].err_limit = 8'd3;
    expect_true($sformatf("scrub test ran (%0d flips)", scrub_flips), scrub_flips > 0);
    run_slots(6);

    // Resynchronization requested by software: every link hunts again
    resync_at = now + 50;
    run_cycles(ORBIT_CLOCKS - (now - last_bc0) + 10);
    run_slots(8);
    expect_states("active again after the resynchronization", want_states);

    // Everything at once
    max_bubbles   = 8;
    error_percent = 15;
    flip_percent  = 10;
    foreach (phase_kind[l]) phase_kind[l] = KIND_RANDOM;
    run_slots(120);

    // Reset in the middle of traffic, then a new bc0 phase and the first frames after it
    run_cycles($urandom_range(SLOT_CLOCKS - 1));
    reset_hold = 4;
    run_cycles(5);
    next_bc0 = now + 150;
    phase_known = 0;
    flip_percent = 0;
    error_percent = 0;
    set_all_kinds(KIND_GOOD);
    run_cycles(160);
    phase_known = 1;
    run_slots(6);
    expect_states("active after reset", want_states);
    error_percent = 10;
    flip_percent  = 10;
    set_all_kinds(KIND_RANDOM);
    run_slots(60);
    set_all_kinds(KIND_GOOD);
    error_percent = 0;
    flip_percent  = 0;
    run_slots(4);

    $display("%0d checks, %0d errors, %0d reports, %0d delivered words, %0d crc, %0d id,", checks,
             errors, reports_seen, delivered_words, crc_bits, id_bits);
    $display("%0d lock losses, %0d single flips, %0d double flips, %0d scrub flips,", lock_losses,
             single_flips, double_flips, scrub_flips);
    $display("%0d scrub corrections, %0d scrub and write races, %0d verdicts cross-checked",
             scrub_pulses, race_flips, cross_checks);
    expect_true("enough coverage",
                reports_seen > 300 && crc_bits > 0 && id_bits > 0 &&
                lock_losses > 0 && double_flips > 0 && single_flips > 0 && race_flips > 0);
    if (errors == 0) begin
      $display("PASS ingress");
      $finish;
    end else begin
      $display("FAIL ingress");
      $fatal(1, "ingress failed");
    end
  end

endmodule
