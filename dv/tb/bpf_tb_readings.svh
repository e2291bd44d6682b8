// Link drops on the verdict clock, the order of the power-on resets, and headers on a down link

// Both resets asserted after time 0, the core reset held up to core clock `core_end`. The caller
// releases presetn_i.
task automatic readings_power_on(input longint core_end);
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
  reset_to.push_back(core_end);
endtask

// One STATUS read started on the current pclk edge, outside the APB agent, against the value of
// the rule and against the model at its completion
task automatic readings_status_now(input int unsigned want, input string what);
  int unsigned data;
  bit error;
  int waits;
  int unsigned model_value;
  int model_error;
  apb_cycle(0, REG_STATUS, 0, data, error, waits);
  model_value = bpf_model_apb_read(REG_STATUS, model_error);
  if (error || data != want) begin
    fail($sformatf("%s: STATUS %08h (PSLVERR %0d), expected %08h", what, data, error, want));
  end
  if (model_value != want) begin
    fail($sformatf("%s: model STATUS %08h, expected %08h", what, model_value, want));
  end
  $display("%s: STATUS %08h at core clock %0d after %0d wait cycles", what, data, cycle, waits);
endtask

// Configuration, commit and one orbit of traffic once both domains are out of reset
task automatic readings_traffic(input tb_config cfg);
  apb_check(REG_ID);
  apb_check(REG_BUILD);
  shadow_now = new();
  program_config(cfg, 0);
  commit_config();
  read_expect(REG_STATUS, 0, "STATUS after the commit");
  src_frame_offset = effective_offset(cfg.frame_offset);
  src_bx_offset = effective_bx(cfg.bx_offset);
  first_bc0 = cycle + bc0_lead;
  plan_orbits(first_bc0, 1);
  min_events = 20;
  finish_checks_at(slot_end(24));
  read_expect(REG_STATUS, 0, "STATUS after traffic");
  expect_no_link_errors(6, 24, "after the power-on resets");
endtask

// Both resets released 1 ps apart, with rst_ni polled on the clock
task automatic test_reset_order_together();
  tb_config cfg;
  cfg = new();
  readings_power_on(40);
  do begin
    @(posedge clk);
    #(1ps);
  end while (!rst_ni);
  presetn = 1'b1;
  @(posedge pclk);
  readings_status_now(0, "first cycle after both resets");
  wait_clocks(300);
  @(posedge pclk);
  readings_status_now(0, "300 clocks after both resets");
  readings_traffic(cfg);
endtask

// Both resets released on the same instant, with the release of presetn_i taken from the edge of
// rst_ni
task automatic test_reset_order_same_instant();
  tb_config cfg;
  cfg = new();
  readings_power_on(40);

  // We start the wait on rst_ni one clock after its fall, as a board would hold it. When a process
  // starts an event control, Verilator 5.052 evaluates only the edge it waits for but updates the
  // last value that every edge of rst_ni shares. A fall written in the same time step is then lost
  // to the negedge rst_ni of the core reset synchronizer, whose output keeps its random initial
  // value up to the first clock edge.
  @(posedge clk);
  @(posedge rst_ni);
  presetn = 1'b1;
  @(posedge pclk);
  readings_status_now(0, "first cycle after both resets");
  wait_clocks(300);
  @(posedge pclk);
  readings_status_now(0, "300 clocks after both resets");
  readings_traffic(cfg);
endtask

// The APB reset ends at clock 40 and the core reset 560 clocks later. The core reset started
// inside the APB reset, so it leaves CONFIG_LOST clear before and after its end.
task automatic test_reset_order_core_late();
  tb_config cfg;
  int unsigned data;
  bit error;
  cfg = new();
  readings_power_on(600);
  wait_clock(40);
  repeat (2) @(posedge pclk);
  presetn <= 1'b1;
  readings_status_now(0, "first cycle after the APB reset, core in reset");
  wait_clocks(100);
  @(posedge pclk);
  readings_status_now(0, "core still in reset");
  apb_read(REG_CORE_STATUS, data, error);
  if (!error) fail($sformatf("CORE_STATUS read in the core reset: %08h without PSLVERR", data));
  if (cycle >= 600) fail("reads inside the core reset ended after it");

  wait_clock(600);
  @(posedge pclk);
  readings_status_now(0, "first cycle after the core reset");
  wait_clocks(300);
  @(posedge pclk);
  readings_status_now(0, "300 clocks after the core reset");
  readings_traffic(cfg);
endtask

// The core reset ends at clock 16 and the APB reset at clock 600. A read started in the first
// cycle after the core reset is held over the rest of the APB reset.
task automatic test_reset_order_apb_late();
  tb_config cfg;
  longint   read_done;
  cfg = new();
  read_done = 0;
  readings_power_on(16);
  wait_clock(16);
  fork
    begin
      @(posedge pclk);
      readings_status_now(0, "read held from the first cycle after the core reset");
      read_done = cycle;
    end
    begin
      wait_clock(600);
      @(posedge pclk);
      presetn <= 1'b1;
    end
  join
  if (read_done < 600)
    fail($sformatf("held read completed on clock %0d, inside the APB reset", read_done));
  @(posedge pclk);
  readings_status_now(0, "next cycle after the APB reset");
  wait_clocks(300);
  @(posedge pclk);
  readings_status_now(0, "300 clocks after the APB reset");
  readings_traffic(cfg);
endtask

// A core reset of 400 clocks in traffic after a commit. CONFIG_LOST is set during it, in the first
// cycle after it and later, until the next commit completes.
task automatic test_reset_order_core_alone();
  tb_config cfg;
  longint   reset_start;
  longint   reset_end;
  longint   restart;
  cfg = new();
  standard_start(cfg, 1);
  min_events  = 40;
  reset_start = first_bc0 + 2600;
  reset_end   = reset_start + 400;
  reset_from.push_back(reset_start);
  reset_to.push_back(reset_end);
  wait_clock(reset_start - 100);
  @(posedge pclk);
  readings_status_now(0, "before the core reset");

  wait_clock(reset_start + 150);
  @(posedge pclk);
  readings_status_now(4, "in the core reset");
  wait_clock(reset_end);
  @(posedge pclk);
  readings_status_now(4, "first cycle after the core reset");
  wait_clocks(300);
  @(posedge pclk);
  readings_status_now(4, "300 clocks after the core reset");

  commit_config();
  @(posedge pclk);
  readings_status_now(0, "after the commit");
  restart = cycle + 300;
  restart_orbits(restart, 1);
  first_bc0 = restart;
  finish_checks_at(slot_end(30));
  read_expect(REG_STATUS, 0, "STATUS after traffic");
endtask

// The words of the event seen for a source slot, against the model's event level run on the
// source payload without the link. The link's objects must change the output, so that a delivery
// shows.
function automatic void readings_expect_undelivered(int index, int link);
  source_slot s;
  seen_event e;
  longint unsigned payload[992];
  longint unsigned delivered[132];
  longint unsigned without[132];
  int unsigned tag[4];
  bit visible;
  s = src_by_index.exists(index) ? src_by_index[index] : null;
  e = seen_of(index);
  if (s == null || e == null) begin
    fail($sformatf("source slot %0d: no event to check the delivery of link %0d", index, link));
    return;
  end
  tag = '{0, 0, 0, 0};
  payload = s.payload;
  bpf_model_event_direct(payload, 0, tag, delivered);
  for (int row = 0; row < ROWS; row++) payload[row*16+link] = '0;
  bpf_model_event_direct(payload, 0, tag, without);

  visible = 0;
  for (int l = 0; l < 2; l++) begin
    for (int w = l == 0 ? 0 : 1; w <= 64; w++) begin
      if (delivered[l*OUT_WORDS+w] != without[l*OUT_WORDS+w]) visible = 1;
      if (e.words[l][w] != without[l*OUT_WORDS+w]) begin
        fail($sformatf(
             "source slot %0d: link %0d word %0d is %016h, without link %0d %016h",
             index,
             l,
             w,
             e.words[l][w],
             link,
             without[l*OUT_WORDS+w]
             ));
      end
    end
  end
  if (!visible)
    fail($sformatf("source slot %0d: the objects of link %0d change no word", index, link));
endfunction

// link_up_i low on the verdict clock W(k) of an ACTIVE link with a good, complete frame: for one
// clock on link 0 in slot 16 and for two clocks on the first hadronic link in slot 24. The link
// is DOWN for that verdict, so slot k is missing with nothing delivered, and its frame starts no
// qualification. Frames from slot k + 1 start 8 clocks late, after the drop, and the link is
// missing for QUAL_COUNT + 1 slots from slot k.
task automatic test_verdict_clock_drop();
  tb_config cfg;
  logic [47:0] want[int];
  int steps[int];
  int slot[2];
  int link[2];
  int length[2];
  int missing;

  cfg = new();
  slot = '{16, 24};
  link = '{0, first_link_of(KIND_HAD)};
  length = '{1, 2};
  standard_start(cfg, 1);
  min_events = 40;
  foreach (slot[i]) begin
    window_t w;
    w.link = link[i];
    w.from = planned_start(slot[i]) + DESKEW;
    w.to   = w.from + length[i];
    down_windows.push_back(w);
  end

  foreach (slot[i]) begin
    longint next;
    longint verdict;
    int size;
    int unsigned state;
    bit error;
    next = planned_start(slot[i] + 1);
    verdict = planned_start(slot[i]) + DESKEW;
    wait_clock(next - 10);
    phy[link[i]].skew = HEADER_WINDOW;
    wait_clock(next + 1);
    if (!src_by_index.exists(slot[i]) || !src_by_index[slot[i]].clean[link[i]]) begin
      fail($sformatf("slot %0d link %0d: frame not whole before the verdict", slot[i], link[i]));
    end
    size = phy[link[i]].beat_time.size();
    if (size < FRAME_WORDS || phy[link[i]].beat_time[size-FRAME_WORDS] != next + HEADER_WINDOW)
    begin
      fail($sformatf(
           "slot %0d link %0d: header not sent on clock 8 of the slot", slot[i] + 1, link[i]));
    end

    // Hunting after the verdict, not qualifying
    wait_clock(verdict + 10);
    apb_read(REG_LINK_STATE, state, error);
    if (error || state[2*link[i]+:2] != 2'(STATE_HUNTING)) begin
      fail($sformatf(
           "slot %0d link %0d: state %0d after the verdict (PSLVERR %0d)",
           slot[i],
           link[i],
           state[2*link[i]+:2],
           error
           ));
    end
    if (cycle >= verdict + SLOT_CLOCKS) begin
      fail($sformatf(
           "LINK_STATE read of slot %0d ended at clock %0d, after the next verdict", slot[i], cycle
           ));
    end
  end

  finish_checks_at(slot_end(44));

  missing = int'(cfg.qual_count) + 1;
  foreach (slot[i]) begin
    for (int k = slot[i]; k < slot[i] + missing; k++) begin
      if (!want.exists(k)) want[k] = '0;
      want[k][ERR_MISSING+link[i]] = 1;
    end
    steps[4*link[i]+2] = missing;
    readings_expect_undelivered(slot[i], link[i]);
  end
  expect_link_bits(6, 42, want, "link_up_i low on the verdict clock");
  expect_link_counts(int'(cfg.qual_count), steps, "link_up_i low on the verdict clock");
endtask

// The muon link delivers its frame of slot 18 and is down from before the end of slot 19 until
// the scrubber has had 128 slots after the flip. A lone header arrives on clock 3 of slot 22,
// while the link is down, in the window of a slot of the same parity. It is ignored, so the half
// still holds the frame of slot 18, and a single-bit flip there at W(24) must count once.
task automatic test_mem_header_link_down();
  tb_config cfg;
  window_t down;
  int empty[$];
  int link;
  longint flip_clock;
  longint header_clock;
  cfg  = new();
  link = NL - 1;
  mem_flip(mem_flip_t'{24, MEM_EVENT, link, $urandom_range(ROWS - 1, 0), mem_random_bit(), 0});
  mem_start(cfg, 30);

  flip_clock = planned_start(24) + DESKEW;
  header_clock = planned_start(22) + 3;
  down.link = link;
  down.from = planned_start(20) - 20;
  down.to = flip_clock + 129 * SLOT_CLOCKS;
  down_windows.push_back(down);
  min_events = 150;

  wait_clock(header_clock - 20);
  if (phy[link].beat_time.size() != 0) fail($sformatf("link %0d still has words queued", link));
  phy[link].beat_time.push_back(header_clock);
  phy[link].beat_data.push_back(header_word(
                                (src_bx_offset + 6 * 22) % CROSSINGS, orbit_plan[0].number, link));
  phy[link].beat_ctrl.push_back(1'b1);
  wait_clock(header_clock + 2);
  if (phy[link].beat_time.size() != 0 || link_is_up(link, header_clock)) begin
    fail($sformatf("link %0d: header not sent on clock %0d while down", link, header_clock));
  end

  finish_checks_at(flip_clock + 132 * SLOT_CLOCKS);
  mem_check_counters('{1, 0, 0, 0, 0, 0});
  mem_check_flags(empty, empty, empty);
endtask

function automatic bit readings_test_known(string name);
  return name inside {"tb_verdict_clock_drop", "tb_reset_order_together", "tb_reset_order_same_instant",
                      "tb_reset_order_core_late", "tb_reset_order_apb_late",
                      "tb_reset_order_core_alone", "tb_mem_header_link_down"};
endfunction

task automatic run_readings_test(input string name);
  case (name)
    "tb_verdict_clock_drop": test_verdict_clock_drop();
    "tb_reset_order_together": test_reset_order_together();
    "tb_reset_order_same_instant": test_reset_order_same_instant();
    "tb_reset_order_core_late": test_reset_order_core_late();
    "tb_reset_order_apb_late": test_reset_order_apb_late();
    "tb_reset_order_core_alone": test_reset_order_core_alone();
    "tb_mem_header_link_down": test_mem_header_link_down();
    default: fail($sformatf("unknown test %s", name));
  endcase
  finish_test(cycle);
endtask
