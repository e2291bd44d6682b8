// Butuan-PF top-level testbench

module bpf_tb;

  import bpf_model_dpi_pkg::*;
  import bpf_tb_pkg::*;

  parameter int unsigned BUILD = bpf_pkg::BUILD_SMALL;
  localparam bit LARGE = BUILD == bpf_pkg::BUILD_LARGE;
  localparam int NL = LARGE ? 16 : 6;
  localparam int NR = LARGE ? 9 : 3;
  localparam int NEVER = 0;

  // Core clock 440.88 MHz
  localparam realtime CLK_HALF = 1.134ns;

  // APB half period, +pclk_half_ps=N (4,885 by default). Set before the first pclk edge and
  // read by every check that counts pclk cycles in time.
  realtime pclk_half = 4.885ns;

  // Watchdog clocks left for the closing register reads, which take longer on the large build
  // (143 reads to the small build's 55)
  localparam int CLOSING_READ_CLOCKS = LARGE ? 16000 : 8000;

  // Ports
  logic                clk;
  logic                rst_ni;
  logic [NL-1:0][63:0] link_data;
  logic [NL-1:0]       link_valid;
  logic [NL-1:0]       link_ctrl;
  logic [NL-1:0]       link_up;
  logic                bc0;
  logic                ocr;
  logic [   2:0][63:0] out_data;
  logic [   2:0]       out_valid;
  logic [   2:0]       out_ctrl;
  logic                pclk;
  logic                presetn;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [  11:0]       paddr;
  logic [  31:0]       pwdata;
  logic [  31:0]       prdata;
  logic                pready;
  logic                pslverr;

  bpf_top #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .link_data_i (link_data),
      .link_valid_i(link_valid),
      .link_ctrl_i (link_ctrl),
      .link_up_i   (link_up),
      .bc0_i       (bc0),
      .ocr_i       (ocr),
      .out_data_o  (out_data),
      .out_valid_o (out_valid),
      .out_ctrl_o  (out_ctrl),
      .pclk_i      (pclk),
      .presetn_i   (presetn),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  // APB clock: low for +pclk_start_ps=N ps (3,300 by default), then toggling every pclk_half
  initial begin
    int start_ps;
    int half_ps;
    if (!$value$plusargs("pclk_start_ps=%d", start_ps)) start_ps = 3300;
    if ($value$plusargs("pclk_half_ps=%d", half_ps)) begin
      if (half_ps <= 0) begin
        $display("FAIL: +pclk_half_ps=%0d is not a half period", half_ps);
        $fatal(1, "pclk_half_ps");
      end
      pclk_half = half_ps * 1ps;
    end
    $display("pclk_i: period %0d ps, first rising edge at %0d ps", int'(2 * pclk_half / 1ps),
             int'((start_ps * 1ps + pclk_half) / 1ps));
    pclk = 1'b0;
    #(start_ps * 1ps);
    forever #(pclk_half) pclk = ~pclk;
  end

  // Test state

  string test_name;
  int seed;
  scoreboard sb;
  link_phy phy[NL];
  longint cycle = 0;
  longint model_base = -1;
  longint max_cycles = 200000;
  int min_events = 10;

  // Core reset windows: rst_ni is low on edges from..to-1
  longint reset_from[$];
  longint reset_to[$];

  // Orbit plan of the source: each entry an orbit start, with or without its bc0 pulse
  typedef struct {
    longint start;
    bit send_bc0;
    bit restart;
    int number;
  } orbit_t;
  orbit_t orbit_plan[$];
  bit bc0_extra[longint];
  bit ocr_at[longint];
  // Orbit IDs that the timebase expects above the source's count, by slot start
  int orbit_ahead[longint];

  // Source slot state
  longint first_bc0 = -1;
  bit control_noise = 0;
  int src_frame_offset = 0;
  int src_bx_offset = 0;
  int src_entry = -1;
  int src_slot = 0;
  int src_count = 0;
  longint src_skip_before = -1;

  // Slots from this clock on carry empty events, so that the counters settle before a read
  longint quiet_after = -1;

  class source_slot;
    int index;
    longint start;
    int slot;
    int crossing;
    int orbit;
    int mode;
    int objects;
    longint unsigned payload[992];
    bit clean[16];
    bit sent[16];
    injection_e injection[16];
  endclass
  source_slot src_by_start  [longint];
  source_slot src_by_index  [int];

  // Faults
  injection_e injection_plan[longint];
  typedef struct {
    int link;
    longint from;
    longint to;
  } window_t;
  window_t down_windows[$];

  // Output monitor
  word_t out_words[2][66];
  int out_index[2] = '{-1, -1};
  longint out_start[2];
  bit out_done[2];
  int idle_errors = 0;
  int objects_link_errors = 0;
  longint objects_link_words = 0;

  // Invariant checks on the model side information
  int side_errors = 0;
  int objects_checked = 0;
  int clusters_checked = 0;
  int frames_cross_checked = 0;

  function automatic void fail(string text);
    sb.fail(text);
  endfunction

  // Link map
  function automatic int kind_of_link(int link);
    if (LARGE) return link < 9 ? 0 : link < 13 ? 1 : link < 15 ? 2 : 3;
    return link < 2 ? 0 : link < 4 ? 1 : link < 5 ? 2 : 3;
  endfunction

  function automatic bit link_is_up(int link, longint t);
    foreach (down_windows[i]) begin
      if (down_windows[i].link == link && t >= down_windows[i].from && t < down_windows[i].to) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit core_reset_at(longint t);
    foreach (reset_from[i]) if (t >= reset_from[i] && t < reset_to[i]) return 1;
    return 0;
  endfunction

  // Orbit plan

  function automatic void renumber_orbits();
    int number;
    longint last;
    number = 0;
    last   = -1;
    foreach (orbit_plan[e]) begin
      bit ocr_seen;
      ocr_seen = 0;
      foreach (ocr_at[t]) if (t > last && t <= orbit_plan[e].start) ocr_seen = 1;
      if (e == 0 || orbit_plan[e].restart || ocr_seen) number = 0;
      else number = (number + 1) & 24'hFFFFFF;
      orbit_plan[e].number = number;
      last = orbit_plan[e].start;
    end
  endfunction

  // Regular orbits from `first`, each with its bc0
  function automatic void plan_orbits(longint first, int count);
    orbit_t entry;
    for (int m = 0; m < count; m++) begin
      entry.start = first + longint'(m) * ORBIT_CLOCKS;
      entry.send_bc0 = 1;
      entry.restart = 0;
      entry.number = 0;
      orbit_plan.push_back(entry);
    end
    renumber_orbits();
  endfunction

  // Moves orbit start m and every later one by delta clocks
  function automatic void shift_orbits(int m, int delta);
    for (int e = m; e < orbit_plan.size(); e++) orbit_plan[e].start += delta;
    renumber_orbits();
  endfunction

  // A fresh orbit 0 at `start` (after a core reset), replacing the plan from there on
  function automatic void restart_orbits(longint start, int count);
    orbit_t entry;
    while (orbit_plan.size() > 0 && orbit_plan[$].start >= start) void'(orbit_plan.pop_back());
    for (int m = 0; m < count; m++) begin
      entry.start = start + longint'(m) * ORBIT_CLOCKS;
      entry.send_bc0 = 1;
      entry.restart = m == 0;
      entry.number = 0;
      orbit_plan.push_back(entry);
    end
    renumber_orbits();
  endfunction

  function automatic bit bc0_on(longint t);
    if (bc0_extra.exists(t)) return 1;
    foreach (orbit_plan[e]) if (orbit_plan[e].start == t && orbit_plan[e].send_bc0) return 1;
    return 0;
  endfunction

  // Source: builds the frames of every slot of the planned orbits

  function automatic longint slot_time(int entry, int slot);
    return orbit_plan[entry].start + src_frame_offset + longint'(slot) * SLOT_CLOCKS;
  endfunction

  function automatic void build_frame(source_slot s, int link, output frame_t words,
                                      output bit ctrl[66], output int count);
    injection_e injection;
    int crossing;
    int orbit;
    int link_id;
    injection = s.injection[link];
    crossing = s.crossing;
    orbit = s.orbit;
    link_id = link;
    if (injection == INJ_CROSSING) crossing = (crossing + 1) % CROSSINGS;
    if (injection == INJ_ORBIT) orbit = (orbit + 1) & 24'hFFFFFF;
    if (injection == INJ_LINK_ID) link_id = link ^ 1;
    foreach (ctrl[i]) ctrl[i] = 0;
    foreach (words[i]) words[i] = '0;
    words[0] = header_word(crossing, orbit, link_id);
    ctrl[0]  = 1;
    for (int row = 0; row < ROWS; row++) words[1+row] = s.payload[row*16+link];
    if (control_noise) words[0][7:0] = 8'($urandom);
    words[63] = trailer_word(frame_crc(words, 63));
    if (control_noise) words[63][47:32] = 16'($urandom);
    ctrl[63] = 1;
    count = 64;
    case (injection)
      INJ_CRC_PAYLOAD: words[31] ^= 64'd1 << $urandom_range(63, 0);
      INJ_CRC_TRAILER: words[63] ^= 64'd1 << $urandom_range(31, 0);
      INJ_SHORT: begin
        words[62] = words[63];
        ctrl[62]  = 1;
        ctrl[63]  = 0;
        count     = 63;
      end
      INJ_BAD_CTRL: begin
        words[21] = {16'h3C5A, 48'h0};
        ctrl[21]  = 1;
      end
      INJ_EXTRA_HEADER: begin
        words[41] = header_word(s.crossing, s.orbit, link);
        ctrl[41]  = 1;
      end
      default:         ;
    endcase
  endfunction

  function automatic void prepare_slot(longint start, int slot, int orbit);
    source_slot s;
    s = new();
    s.index = src_count++;
    s.start = start;
    s.slot = slot;
    s.crossing = (src_bx_offset + 6 * slot) % CROSSINGS;
    s.orbit = orbit;
    s.mode = quiet_after >= 0 && start >= quiet_after ? GEN_EMPTY : event_mode(s.index);
    event_settings(s.index);
    s.objects = bpf_gen_event(s.mode, s.payload);
    event_generated(s);
    for (int link = 0; link < NL; link++) begin
      frame_t words;
      bit ctrl[66];
      int count;
      longint first;
      longint last;
      bit up;
      longint key;
      key = longint'(s.index) * 16 + link;
      s.injection[link] = injection_plan.exists(key) ? injection_plan[key] : INJ_NONE;
      s.sent[link] = 0;
      s.clean[link] = 0;
      if (!link_is_up(link, start) || s.injection[link] == INJ_DROP) continue;
      build_frame(s, link, words, ctrl, count);
      if (planned_skew(s.index, link) >= 0) phy[link].skew = planned_skew(s.index, link);
      s.sent[link] = phy[link].send(start, words, ctrl, count, s.injection[link], first, last);
      if (!s.sent[link]) continue;
      up = 1;
      for (longint t = first; t <= last; t++) up &= link_is_up(link, t);
      s.clean[link] = s.injection[link] == INJ_NONE && up && first <= start + HEADER_WINDOW &&
          last <= start + DESKEW - 1;
    end
    src_by_start[start]   = s;
    src_by_index[s.index] = s;
    spec_slot_prepared(s);
    mem_slot_prepared(s);
  endfunction

  // Prepares every slot that starts by clock t
  function automatic void source_step(longint t);
    if (src_entry < 0) begin
      if (orbit_plan.size() == 0) return;
      src_entry = 0;
      src_slot  = 0;
    end
    forever begin
      longint start;
      if (src_entry >= orbit_plan.size()) return;
      start = slot_time(src_entry, src_slot);
      if (src_slot >= SLOTS_PER_ORBIT || (src_entry + 1 < orbit_plan.size() && start >= slot_time(
              src_entry + 1, 0
          ))) begin
        src_entry++;
        src_slot = 0;
        continue;
      end
      if (start > t) return;
      if (start >= src_skip_before) prepare_slot(start, src_slot, orbit_plan[src_entry].number);
      src_slot++;
    end
  endfunction

  // Model side

  // Model side information of the event just popped, checked against the source
  function automatic void side_checks(expected_event e);
    source_slot s;
    int truncated[9][4];
    int verdict[16];
    int state[16];
    int delivered[16];
    int objects;
    int next_object;
    int ahead;

    foreach (truncated[r, k]) truncated[r][k] = 0;
    s = src_by_start.exists(e.start) ? src_by_start[e.start] : null;
    ahead = orbit_ahead.exists(e.start) ? orbit_ahead[e.start] : 0;

    for (int link = 0; link < NL; link++) begin
      bpf_model_event_link(link, verdict[link], state[link], delivered[link]);
      if (s != null && s.clean[link] && verdict[link] != (ahead != 0 ? 2 : 3)) begin
        side_errors++;
        fail($sformatf(
             "slot %0d link %0d: clean on-time frame got verdict %0d in the model",
             e.slot,
             link,
             verdict[link]
             ));
      end
    end
    if (s != null && (s.crossing != e.crossing || ((s.orbit + ahead) & 24'hFFFFFF) != e.orbit)) begin
      side_errors++;
      fail($sformatf(
           "slot start %0d: model tag crossing %0d orbit %0d, source sent %0d %0d",
           e.start,
           e.crossing,
           e.orbit,
           s.crossing,
           s.orbit
           ));
    end

    // Objects: each delivered word once, in input position order, and in exactly one core
    objects = bpf_model_event_object_count();
    next_object = 0;
    if (s != null) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int link = 0; link < NL; link++) begin
          word_t word;
          int mrow;
          int mlink;
          longint unsigned mword;
          int region;
          int slot;
          word = s.payload[row*16+link];
          if (!delivered[link] || !word[63]) continue;
          if (next_object >= objects) begin
            side_errors++;
            fail($sformatf(
                 "slot %0d: model lists %0d objects, row %0d link %0d missing",
                 e.slot,
                 objects,
                 row,
                 link
                 ));
            break;
          end
          bpf_model_event_object(next_object, mrow, mlink, mword, region, slot);
          next_object++;
          if (mrow != row || mlink != link || mword != word) begin
            side_errors++;
            fail($sformatf(
                 "slot %0d: model object %0d is row %0d link %0d %016h, source row %0d link %0d %016h",
                 e.slot,
                 next_object - 1,
                 mrow,
                 mlink,
                 mword,
                 row,
                 link,
                 word
                 ));
          end
        end
      end
      if (next_object != objects) begin
        side_errors++;
        fail($sformatf(
             "slot %0d: model lists %0d objects, source delivered %0d", e.slot, objects, next_object
             ));
      end
      frames_cross_checked++;
    end

    for (int i = 0; i < objects; i++) begin
      int row;
      int link;
      longint unsigned word;
      int region;
      int slot;
      int core;
      bpf_model_event_object(i, row, link, word, region, slot);
      core = bpf_gen_core_region(int'($signed(word[46:36])), int'($signed(word[35:25])));
      objects_checked++;
      if (core < 0 || core >= NR) begin
        side_errors++;
        fail($sformatf("slot %0d: object row %0d link %0d has no core region", e.slot, row, link));
      end else if (region < 0) begin
        truncated[core][kind_of_link(link)]++;
      end else if (region != core) begin
        side_errors++;
        fail($sformatf(
             "slot %0d: object row %0d link %0d %016h stored in core of region %0d, not %0d",
             e.slot,
             row,
             link,
             word,
             region,
             core
             ));
      end
    end

    for (int r = 0; r < NR; r++) begin
      int unsigned counts[8];
      int unsigned stored[4];
      bpf_model_event_region(r, counts, stored);
      for (int k = 0; k < 4; k++) begin
        if (counts[2*k] != truncated[r][k]) begin
          side_errors++;
          fail($sformatf(
               "slot %0d region %0d kind %0d: %0d core truncations counted, %0d objects lost",
               e.slot,
               r,
               k,
               counts[2*k],
               truncated[r][k]
               ));
        end
      end
      for (int h = 0; h < 24; h++) begin
        int unsigned et;
        int unsigned charged;
        int unsigned neutral;
        if (bpf_model_event_cluster(r, h, et, charged, neutral) != 0) begin
          clusters_checked++;
          if (charged + neutral != et) begin
            side_errors++;
            fail($sformatf(
                 "slot %0d region %0d cluster %0d: charged %0d + neutral %0d != ET %0d",
                 e.slot,
                 r,
                 h,
                 charged,
                 neutral,
                 et
                 ));
          end
        end
      end
    end
    event_popped(e, s);
  endfunction

  function automatic void pop_model_events();
    longint unsigned word0;
    longint unsigned words[132];
    int unsigned tag[4];
    while (bpf_model_pop_event(
        word0, words, tag
    ) != 0) begin
      expected_event   e;
      longint unsigned start;
      longint unsigned deadline;
      e = new();
      bpf_model_event_times(start, deadline);
      e.word0 = longint'(word0) + model_base;
      e.start = longint'(start) + model_base;
      e.deadline = longint'(deadline) + model_base;
      e.slot = int'(tag[0]);
      e.crossing = int'(tag[1]);
      e.orbit = int'(tag[2]);
      e.epoch = int'(tag[3]);
      for (int l = 0; l < 2; l++) for (int w = 0; w < OUT_WORDS; w++) e.words[l][w] = words[l*66+w];
      if (e.word0 != e.deadline - 1 + LATENCY) begin
        fail($sformatf("model: slot %0d word 0 at %0d, deadline %0d", e.slot, e.word0, e.deadline));
      end
      side_checks(e);
      objects_popped(e);
      disp_popped(e);
      cover_model_event(e);
      sb.add(e);
    end
  endfunction

  // Clock by clock

  function automatic void model_clock();
    longint unsigned data[16];
    foreach (data[i]) data[i] = i < NL ? link_data[i] : 64'd0;
    bpf_model_clock(int'(bc0), int'(ocr), 32'(link_valid), 32'(link_ctrl), 32'(link_up), data);
  endfunction

  function automatic void check_idle_and_timing(longint now);
    for (int l = 0; l < 3; l++) begin
      int valid;
      int ctrl;
      longint unsigned data;
      // Data is only defined once the block is out of reset
      if (!out_valid[l] && out_data[l] != 0 && model_base >= 0 && now - model_base >= 2) begin
        idle_errors++;
        if (idle_errors <= 5)
          fail($sformatf("clock %0d: link %0d idle with data %016h", now, l, out_data[l]));
      end
      // The simulator applies an asynchronous reset on its edge, so a reset net that starts low from
      // the random initial state clears its flops only at the first clock edge
      if (model_base < 0) begin
        if (l == 2) objects_reset_clock(now);
        if (out_valid[l] && now > 0) begin
          idle_errors++;
          if (idle_errors <= 5)
            fail($sformatf("clock %0d: link %0d valid during core reset", now, l));
        end
        continue;
      end
      bpf_model_output(l, valid, ctrl, data);
      if (l == 2) begin
        check_objects_link(now, valid, ctrl, data);
        continue;
      end
      if (int'(out_valid[l]) != valid || (valid != 0 && int'(out_ctrl[l]) != ctrl)) begin
        idle_errors++;
        if (idle_errors <= 5) begin
          fail($sformatf(
               "clock %0d: link %0d valid %0d ctrl %0d, model valid %0d ctrl %0d",
               now,
               l,
               out_valid[l],
               out_ctrl[l],
               valid,
               ctrl
               ));
        end
      end
    end
  endfunction

  // Objects link, word by word against the model on every clock
  function automatic void check_objects_link(longint now, int valid, int ctrl,
                                             longint unsigned data);
    longint unsigned seen;
    bit ok;
    seen = out_valid[2] ? out_data[2] : 64'd0;
    if (!valid) data = 0;
    if (valid) objects_link_words++;
    ok = int'(out_valid[2]) == valid && (valid == 0 || int'(out_ctrl[2]) == ctrl) && seen == data;
    objects_clock(now, valid, data, ok);
    if (ok) return;
    objects_link_errors++;
    if (objects_link_errors <= 20) begin
      fail($sformatf(
           "clock %0d: link 2 valid %0d ctrl %0d data %016h, model valid %0d ctrl %0d data %016h",
           now,
           out_valid[2],
           out_ctrl[2],
           seen,
           valid,
           ctrl,
           data
           ));
    end
  endfunction

  function automatic void monitor(longint now);
    for (int l = 0; l < 2; l++) begin
      if (out_index[l] < 0) begin
        if (out_valid[l] && out_ctrl[l]) begin
          out_index[l] = 1;
          out_start[l] = now;
          out_words[l][0] = out_data[l];
          out_done[l] = 0;
        end
        continue;
      end
      if (!out_valid[l]) begin
        fail($sformatf(
             "clock %0d: link %0d event started at %0d stops after %0d words",
             now,
             l,
             out_start[l],
             out_index[l]
             ));
        out_index[l] = -1;
        continue;
      end
      if (out_ctrl[l] != (out_index[l] == 65)) begin
        fail($sformatf(
             "clock %0d: link %0d word %0d has ctrl %0d", now, l, out_index[l], out_ctrl[l]));
      end
      out_words[l][out_index[l]] = out_data[l];
      out_index[l]++;
      if (out_index[l] == OUT_WORDS) begin
        out_index[l] = -1;
        out_done[l]  = 1;
      end
    end
    if (out_done[0] && out_done[1]) begin
      out_done[0] = 0;
      out_done[1] = 0;
      if (out_start[0] != out_start[1]) begin
        fail($sformatf(
             "output links start one event at clocks %0d and %0d", out_start[0], out_start[1]));
      end
      sb.dut_event(out_start[0], out_words);
    end
  endfunction

  function automatic void drive_next(longint t);
    bit next_reset;
    next_reset = core_reset_at(t);
    if (rst_ni && next_reset) begin
      // Core reset asserted after this edge: the model and the monitor drop what is in flight
      bpf_model_core_reset();
      model_base = -1;
      sb.flush();
      out_index = '{-1, -1};
      out_done  = '{0, 0};
    end
    rst_ni <= !next_reset;
    bc0 <= bc0_on(t);
    ocr <= ocr_at.exists(t);
    source_step(t);
    for (int l = 0; l < NL; l++) begin
      bit valid;
      bit ctrl;
      word_t data;
      phy[l].tick(t, valid, ctrl, data);
      link_valid[l] <= valid;
      link_ctrl[l] <= ctrl;
      link_data[l] <= data;
      link_up[l] <= link_is_up(l, t);
    end
  endfunction

  always @(posedge clk) begin
    longint now;
    now = cycle;
    cycle++;
    if (rst_ni) begin
      if (model_base < 0) model_base = now;
      model_clock();
    end
    check_idle_and_timing(now);
    if (rst_ni) pop_model_events();

    // The outputs at the first edge can still hold the random initial state, as in the idle check
    if (now > 0) monitor(now);
    sb.check_overdue(now);
    cover_core_step(now);
    drive_next(now + 1);
    if (now >= max_cycles) begin
      $display("FAIL %s seed %0d: watchdog, run exceeds %0d clocks", test_name, seed, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // APB master

  // One transfer, started on the current pclk edge
  task automatic apb_cycle(input bit write, input int unsigned addr, input int unsigned wdata,
                           output int unsigned rdata, output bit error, output int waits);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= 12'(addr);
    pwdata <= wdata;
    @(posedge pclk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge pclk);
      if (pready) break;
      waits++;
      if (waits > 2000) begin
        fail($sformatf("APB %s %03h: no PREADY after 2000 cycles", write ? "write" : "read", addr));
        $fatal(1, "APB hang");
      end
    end
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  // A CTRL write that sets COMMIT, RESYNC or CLEAR is held until the core has taken its requests,
  // so the model takes every write at its completion. Once the APB side is open, such a write
  // completes within 9 pclk_i cycles plus 8 core clocks of its setup edge.
  function automatic bit ctrl_request(int unsigned addr, int unsigned data);
    return addr == REG_CTRL && (data & (CTRL_COMMIT | CTRL_RESYNC | CTRL_CLEAR)) != 0;
  endfunction

  // After an APB reset the first request write also waits for the handshakes that the reset cut
  // to drain, so the bound is checked only on writes well after the reset
  realtime presetn_rise_time = -1;
  always @(posedge presetn) presetn_rise_time = $realtime;

  function automatic bit apb_side_open(realtime setup);
    return presetn && setup - presetn_rise_time > 16 * 2 * pclk_half + 16 * 2 * CLK_HALF;
  endfunction

  int ctrl_writes_timed = 0;
  realtime ctrl_span_longest = 0;

  function automatic void check_ctrl_waits(int unsigned addr, int unsigned data, int waits,
                                           realtime done);
    realtime setup;
    realtime span;
    setup = done - (waits + 1) * 2 * pclk_half;
    span  = done - setup;
    if (!ctrl_request(addr, data) || !apb_side_open(setup)) return;
    ctrl_writes_timed++;
    if (span > ctrl_span_longest) ctrl_span_longest = span;
    if (span > 9 * 2 * pclk_half + 8 * 2 * CLK_HALF + 1ps) begin
      fail($sformatf(
           "CTRL write %08h completes %0.3f ns after its setup edge, %0d wait states",
           data,
           span / 1ns,
           waits
           ));
    end
  endfunction

  task automatic apb_checked_write(input int unsigned addr, input int unsigned data,
                                   output bit error);
    int unsigned rdata;
    int waits;
    int expected_error;
    apb_cycle(1, addr, data, rdata, error, waits);
    check_ctrl_waits(addr, data, waits, $realtime);
    expected_error = bpf_model_apb_write(addr, data);
    if (expected_error != int'(error)) begin
      fail($sformatf(
           "APB write %03h data %08h: PSLVERR %0d, expected %0d", addr, data, error, expected_error
           ));
    end
  endtask

  // Counter registers, which may step more than once while a read waits for the core
  function automatic bit counter_addr(int unsigned addr);
    return addr >= 'h500 && addr < 'h800;
  endfunction

  // A counter read is correct anywhere between the model's values at its two ends
  function automatic bit counter_between(int unsigned seen, int unsigned first_value,
                                         int unsigned last_value);
    int unsigned lo;
    int unsigned hi;
    lo = first_value < last_value ? first_value : last_value;
    hi = first_value < last_value ? last_value : first_value;
    return seen >= lo && seen <= hi;
  endfunction

  // Read checked against the model over the request window
  task automatic apb_checked_read(input int unsigned addr, output int unsigned data,
                                  output bit error);
    int unsigned first_value;
    int unsigned last_value;
    int unsigned seen;
    int first_error;
    int last_error;
    int waits;
    first_value = bpf_model_apb_read(addr, first_error);
    apb_cycle(0, addr, 0, data, error, waits);
    last_value = bpf_model_apb_read(addr, last_error);
    seen = data;
    if (addr == REG_STATUS) begin
      // COMMIT_PENDING may clear in the block before the model is told
      first_value &= ~32'd1;
      last_value &= ~32'd1;
      seen &= ~32'd1;
    end
    if (int'(error) != first_error && int'(error) != last_error) begin
      fail($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, error, last_error));
    end else if (counter_addr(addr) && !error) begin
      if (!counter_between(seen, first_value, last_value)) begin
        fail($sformatf(
             "APB read %03h: %0d, expected %0d to %0d", addr, seen, first_value, last_value));
      end
    end else if (seen != first_value && seen != last_value) begin
      fail($sformatf("APB read %03h: %08h, expected %08h", addr, seen, last_value));
    end
  endtask

  // Every access goes through one agent process. Verilator inlines a task at each call site,
  // so the checking code above then exists once instead of at every register access.
  typedef enum int {
    APB_WRITE,
    APB_READ,
    APB_RAW_WRITE,
    APB_RAW_READ
  } apb_kind_e;

  typedef struct {
    apb_kind_e   kind;
    int unsigned addr;
    int unsigned data;
  } apb_request_t;

  apb_request_t apb_requests[$];
  int apb_issued = 0;
  int apb_completed = 0;
  int unsigned apb_result_data;
  bit apb_result_error;
  int apb_result_waits;

  initial begin : apb_agent
    apb_request_t request;
    forever begin
      @(posedge pclk);
      if (apb_requests.size() == 0) continue;
      request = apb_requests.pop_front();
      case (request.kind)
        APB_WRITE: begin
          apb_checked_write(request.addr, request.data, apb_result_error);
          apb_result_data  = 0;
          apb_result_waits = 0;
        end
        APB_READ: begin
          apb_checked_read(request.addr, apb_result_data, apb_result_error);
          apb_result_waits = 0;
        end
        default: begin
          apb_cycle(request.kind == APB_RAW_WRITE, request.addr, request.data, apb_result_data,
                    apb_result_error, apb_result_waits);
        end
      endcase
      apb_completed++;
    end
  end

  task automatic apb_do(input apb_kind_e kind, input int unsigned addr, input int unsigned data,
                        output int unsigned rdata, output bit error, output int waits);
    int ticket;
    apb_requests.push_back('{kind, addr, data});
    apb_issued++;
    ticket = apb_issued;
    wait (apb_completed >= ticket);
    rdata = apb_result_data;
    error = apb_result_error;
    waits = apb_result_waits;
  endtask

  // Unchecked transfer
  task automatic apb_transfer(input bit write, input int unsigned addr, input int unsigned wdata,
                              output int unsigned rdata, output bit error, output int waits);
    apb_do(write ? APB_RAW_WRITE : APB_RAW_READ, addr, wdata, rdata, error, waits);
  endtask

  task automatic apb_write(input int unsigned addr, input int unsigned data);
    int unsigned rdata;
    bit error;
    int waits;
    apb_do(APB_WRITE, addr, data, rdata, error, waits);
  endtask

  task automatic apb_read(input int unsigned addr, output int unsigned data, output bit error);
    int waits;
    apb_do(APB_READ, addr, 0, data, error, waits);
  endtask

  task automatic apb_check(input int unsigned addr);
    int unsigned data;
    bit error;
    int waits;
    apb_do(APB_READ, addr, 0, data, error, waits);
  endtask

  // Configuration

  tb_config shadow_now;

  task automatic program_config(input tb_config cfg, input bit force_write);
    int unsigned addrs[$];
    int unsigned values[$];
    int unsigned old_addrs[$];
    int unsigned old_values[$];
    cfg.registers(addrs, values);
    shadow_now.registers(old_addrs, old_values);
    foreach (addrs[i]) begin
      if (force_write || values[i] != old_values[i]) apb_write(addrs[i], values[i]);
    end
    shadow_now = cfg.clone();
    for (int i = 0; i < 8; i++) bpf_gen_set($sformatf("median%0d", i), int'(cfg.median[i]));
  endtask

  // Commit and wait for the copy; the model is told when STATUS shows it done
  task automatic commit_config();
    int unsigned status;
    bit error;
    int polls;
    apb_write(REG_CTRL, CTRL_COMMIT);
    polls = 0;
    forever begin
      int waits;
      apb_transfer(0, REG_STATUS, 0, status, error, waits);
      if (error) fail("STATUS read with PSLVERR");
      if ((status & 1) == 0) break;
      polls++;
      if (polls > 1000) begin
        fail("COMMIT_PENDING does not clear");
        return;
      end
    end
    if (bpf_model_commit_complete() != 0) begin
      fail("commit completed where the model cannot follow");
    end
  endtask

  // Waiting

  task automatic wait_clock(input longint t);
    while (cycle < t) @(posedge clk);
  endtask

  task automatic wait_clocks(input int n);
    wait_clock(cycle + n);
  endtask

  // Clock of the next planned slot start at or after t, on the source schedule
  function automatic longint next_source_start(longint t);
    foreach (orbit_plan[e]) begin
      for (int k = 0; k < SLOTS_PER_ORBIT; k++) begin
        longint n;
        n = slot_time(e, k);
        if (n >= t && (e + 1 >= orbit_plan.size() || n < slot_time(e + 1, 0))) return n;
      end
    end
    return -1;
  endfunction

  // Start of source slot `index`, once it has been prepared
  function automatic longint start_of(int index);
    return src_by_index.exists(index) ? src_by_index[index].start : -1;
  endfunction

  // Power-on and first orbit

  task automatic power_on();
    // Both resets fall after time 0, so that the asynchronous reset sees an edge whatever the
    // random initial values
    rst_ni  = 1'b1;
    presetn = 1'b1;
    #(0.2ns);
    rst_ni = 1'b0;
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    bc0 = 1'b0;
    ocr = 1'b0;
    link_valid = '0;
    link_ctrl = '0;
    link_data = '0;
    link_up = '1;
    reset_from.push_back(0);
    reset_to.push_back(16);
    wait_clock(40);
    repeat (2) @(posedge pclk);
    presetn <= 1'b1;
    repeat (3) @(posedge pclk);
  endtask

  // Counters and state against the model at the end of a run
  function automatic void status_registers(output int unsigned addrs[$]);
    addrs = '{
        REG_STATUS,
        REG_CORE_STATUS,
        REG_LINK_STATE,
        REG_EVENTS,
        REG_SKIPPED,
        REG_RESYNCS,
        REG_BC0_ERRORS
    };
    for (int l = 0; l < NL; l++)
    for (int c = 0; c < 4; c++) addrs.push_back(REG_LINK_COUNT + 16 * l + 4 * c);
    for (int r = 0; r < NR; r++)
    for (int c = 0; c < 8; c++) addrs.push_back(REG_REGION_COUNT + 32 * r + 4 * c);
  endfunction

  task automatic check_registers();
    int unsigned addrs[$];
    status_registers(addrs);
    foreach (addrs[i]) apb_check(addrs[i]);
  endtask

  task automatic finish_test(input longint end_cycle);
    wait_clock(end_cycle);

    // Region counters count an event some time after its verdict, a time the specification
    // leaves open, so they are read once only empty events are in flight.
    quiet_after = cycle;
    wait_clocks(10 * SLOT_CLOCKS);
    check_registers();
    closing_checks();
  endtask

  // Checks after the last read of a test, then the verdict
  task automatic closing_checks();
    int latency;

    // The gate-level replay records a read on the APB edge after it completes, so the last one
    // needs two more edges to reach the dump
    repeat (2) @(posedge pclk);
    sb.check_overdue(cycle - OUT_WORDS - SLOT_CLOCKS);
    latency = sb.single_latency();
    if (latency >= 0) begin
      $display("latency: %0d clocks", latency);
      if (latency + 8 > 600) fail($sformatf("latency %0d + 8 exceeds 600 clocks", latency));
    end else if (latency == -2) begin
      foreach (sb.latency_count[l]) begin
        fail($sformatf("latency %0d clocks on %0d events", l, sb.latency_count[l]));
      end
    end else begin
      fail("no event to measure the latency on");
    end
    if (sb.compared < min_events) begin
      fail($sformatf("only %0d events compared, at least %0d expected", sb.compared, min_events));
    end
    if (ctrl_writes_timed > 0) begin
      $display(
          "CTRL request writes: %0d timed, the longest completes %0.3f ns after its setup edge",
          ctrl_writes_timed, ctrl_span_longest / 1ns);
    end
    if (bpf_model_ambiguity_count() != 0) begin
      fail($sformatf("%0d situations outside the specification", bpf_model_ambiguity_count()));
    end
    $display(
        "%s: %0d events compared, %0d with differences, %0d objects and %0d clusters checked, %0d frames cross-checked",
        test_name, sb.compared, sb.mismatched_events, objects_checked, clusters_checked,
        frames_cross_checked);
    if (sb.errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d failures", test_name, sb.errors);
    $finish;
  endtask

  `include "bpf_tb_tests.svh"
  `include "bpf_tb_large.svh"
  `include "bpf_tb_recovery.svh"
  `include "bpf_tb_mem.svh"
  `include "bpf_tb_spec.svh"
  `include "bpf_tb_cover.svh"
  `include "bpf_tb_dump.svh"
  `include "bpf_tb_soak.svh"
  `include "bpf_tb_large_full.svh"
  `include "bpf_tb_large_errors.svh"
  `include "bpf_tb_gate.svh"
  `include "bpf_tb_probe.svh"
  `include "bpf_tb_probe2.svh"
  `include "bpf_tb_rules.svh"
  `include "bpf_tb_spec_ports.svh"
  `include "bpf_tb_readings.svh"
  `include "bpf_tb_objects.svh"
  `include "bpf_tb_displaced.svh"
  `include "bpf_tb_crossing.svh"

  always @(posedge pclk) cover_apb_step();

`ifdef BPF_TB_FLIP
  // Memory errors: flips land through each bpf_ecc_ram's flip_bit, half a clock after the edge
  for (genvar l = 0; l < NL; l++) begin : g_event_flip
    always @(negedge clk) begin
      int address;
      int bit_index;
      while (mem_take(
          0, l, address, bit_index
      )) begin
        u_dut.u_ingress.g_link[l].u_buffer.u_ecc_ram.flip_bit(address, bit_index);
      end
    end
  end

  for (genvar r = 0; r < NR; r++) begin : g_candidate_flip
    for (genvar b = 0; b < 2; b++) begin : g_bank
      always @(negedge clk) begin
        int address;
        int bit_index;
        while (mem_take(
            1, 2 * r + b, address, bit_index
        )) begin
          u_dut.gen_engine[r].u_region_engine.u_buffer.g_bank[b].u_ecc_ram.flip_bit(address,
                                                                                    bit_index);
        end
      end
    end
  end

  for (genvar o = 0; o < 2; o++) begin : g_output_flip
    always @(negedge clk) begin
      int address;
      int bit_index;
      while (mem_take(
          2, o, address, bit_index
      )) begin
        u_dut.u_output_framer.g_link[o].u_buffer.u_ecc_ram.flip_bit(address, bit_index);
      end
    end
  end
`endif

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_occupancy";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new(test_name, seed);
    foreach (phy[l]) phy[l] = new(l);
    bpf_model_init(int'(LARGE));
    bpf_gen_init(int'(LARGE), seed);
    if (soak_test_known(test_name)) run_soak_test(test_name);
    else if (spec_ports_test_known(test_name)) run_spec_ports_test(test_name);
    else if (readings_test_known(test_name)) run_readings_test(test_name);
    else run_test();
  end

endmodule
