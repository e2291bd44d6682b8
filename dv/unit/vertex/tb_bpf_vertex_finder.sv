// Vertex finder against a sequential model of the vertex rules

module tb_bpf_vertex_finder;

  import bpf_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;
  localparam bit LARGE = BUILD == BUILD_LARGE;

  localparam int NumLinks = num_links(LARGE);
  localparam int TrackFirst = first_link(LARGE, KIND_TRACK);
  localparam int TrackLanes = num_kind_links(LARGE, KIND_TRACK);
  localparam int Rows = PAYLOAD_WORDS;
  localparam int WatchdogCycles = 200000;
  // Tracks drawn per random event
  localparam int FirstCounts[6] = '{1, 5, 40, 200, 500, 2000};
  localparam int SecondCounts[5] = '{3000, 60, 0, 10, 400};

  class event_c;
    bpf_word_t words[Rows][MAX_LINKS];
    bpf_tag_t tag;
    int deadline;
    string name;
    bpf_vertex_t vertex;
    // Centre of the winning window, for coverage of the edges
    int centre;

    function new(string event_name);
      name = event_name;
      for (int row = 0; row < Rows; row++) begin
        for (int link = 0; link < MAX_LINKS; link++) begin
          words[row][link] = '0;
        end
      end
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic row_valid;
  logic [5:0] row_index;
  bpf_word_t [NumLinks-1:0] row_data;
  bpf_tag_t row_tag;
  bpf_cfg_t [1:0] cfg;
  bpf_sched_t sched;
  bpf_vertex_t vertex;
  logic vertex_valid;
  bpf_tag_t vertex_tag;

  always #1 clk = ~clk;

  bpf_vertex_finder #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i         (clk),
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

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("error: %s", message);
    end
  endfunction

  // Model

  function automatic int signed_field(input bpf_word_t word, input int high, input int low);
    int width = high - low + 1;
    int value = int'((word >> low) & ((64'd1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  function automatic void model_event(event_c ev, input bpf_cfg_t bank);
    longint weight_sum[128];
    longint z_sum[128];
    longint best_sum = 0;
    int best = 1;
    longint sw;
    longint sz;
    longint z;

    for (int bin = 0; bin < 128; bin++) begin
      weight_sum[bin] = 0;
      z_sum[bin] = 0;
    end
    for (int row = 0; row < Rows; row++) begin
      for (int lane = 0; lane < TrackLanes; lane++) begin
        bpf_word_t word = ev.words[row][TrackFirst+lane];
        int pt = int'(word[62:47]);
        int quality = int'(word[13:11]);
        int z0 = signed_field(word, 24, 15);
        int weight;
        if (!word[63] || quality < int'(bank.vtx_qual_min) || pt < int'(bank.vtx_pt_min)) continue;
        weight = pt < int'(bank.vtx_pt_sat) ? pt : int'(bank.vtx_pt_sat);
        weight_sum[(z0+512)/8] += longint'(weight);
        z_sum[(z0+512)/8] += longint'(weight) * z0;
      end
    end

    for (int centre = 1; centre <= 126; centre++) begin
      longint window = weight_sum[centre-1] + weight_sum[centre] + weight_sum[centre+1];
      if (window > best_sum) begin
        best_sum = window;
        best = centre;
      end
    end
    ev.centre = best;
    if (best_sum == 0) begin
      ev.vertex = '0;
      return;
    end
    sw = best_sum;
    sz = z_sum[best-1] + z_sum[best] + z_sum[best+1];
    // Division truncates towards zero, step down for a negative inexact quotient
    z  = sz / sw;
    if (sz % sw != 0 && sz < 0) z--;
    ev.vertex = '{valid: 1'b1, z: Z0_W'(z), frac: sz % sw != 0, sum_pt: VTX_SUM_W'(sw)};
  endfunction

  // Stimulus

  bpf_cfg_t banks[2];

  function automatic bpf_word_t track(input int pt, input int z0, input int quality);
    bpf_word_t word = {$urandom, $urandom};
    word[63] = 1'b1;
    word[62:47] = 16'(pt);
    word[24:15] = 10'(z0);
    word[13:11] = 3'(quality);
    return word;
  endfunction

  // Lanes of the other kinds carry objects that must not count
  function automatic event_c new_event(input string name);
    event_c ev = new(name);
    for (int row = 0; row < Rows; row++) begin
      for (int link = TrackLanes; link < NumLinks; link++) begin
        ev.words[row][link] = {1'b1, 31'($urandom), $urandom};
      end
    end
    return ev;
  endfunction

  function automatic int clamp_z0(input int z0);
    return z0 < -512 ? -512 : z0 > 511 ? 511 : z0;
  endfunction

  // A few vertices with spread plus a flat background
  function automatic event_c random_event(input string name, input int count);
    event_c ev = new_event(name);
    int centres[3];
    for (int i = 0; i < 3; i++) centres[i] = $urandom_range(1023) - 512;
    for (int n = 0; n < count; n++) begin
      int row = $urandom_range(Rows - 1);
      int lane = $urandom_range(TrackLanes - 1);
      int z0;
      int pt = $urandom_range(7) == 0 ? $urandom_range(65535) : $urandom_range(600);
      if ($urandom_range(3) == 0) begin
        z0 = $urandom_range(1023) - 512;
      end else begin
        z0 = clamp_z0(centres[$urandom_range(2)] + $urandom_range(40) - 20);
      end
      ev.words[row][lane] = track(pt, z0, $urandom_range(7));
    end
    // Null track words with stray bits
    for (int n = 0; n < 4; n++) begin
      ev.words[$urandom_range(Rows-1)][$urandom_range(TrackLanes-1)] = {1'b0, 31'($urandom),
                                                                        $urandom};
    end
    return ev;
  endfunction

  function automatic event_c one_bin_event(input string name, input int bin, input int pt);
    event_c ev = new_event(name);
    for (int row = 0; row < Rows; row++) begin
      for (int lane = 0; lane < TrackLanes; lane++) begin
        ev.words[row][lane] =
            track(pt < 0 ? $urandom_range(65535) : pt, bin * 8 - 512 + $urandom_range(7), 7);
      end
    end
    return ev;
  endfunction

  function automatic event_c point_event(input string name, input int z0, input int pt,
                                         input int count);
    event_c ev = new_event(name);
    for (int n = 0; n < count; n++) begin
      ev.words[n/TrackLanes][n%TrackLanes] = track(pt, z0, 7);
    end
    return ev;
  endfunction

  // Two equal clusters far apart: the lower centre wins
  function automatic event_c tie_event(input string name);
    event_c ev = new_event(name);
    int low = $urandom_range(300) - 500;
    int high = low + 200 + $urandom_range(300);
    for (int n = 0; n < 6; n++) begin
      ev.words[n][0] = track(50 + 10 * n, low + n, 7);
      ev.words[n+10][0] = track(50 + 10 * n, clamp_z0(high - n), 7);
    end
    return ev;
  endfunction

  // One track of equal weight in each of two bins
  function automatic event_c two_point_event(input string name, input int low, input int high);
    event_c ev = new_event(name);
    ev.words[0][0] = track(60, low, 7);
    ev.words[3][TrackLanes-1] = track(60, high, 7);
    return ev;
  endfunction

  // Mean between two integers below zero
  function automatic event_c floor_event(input string name);
    event_c ev = new_event(name);
    int z0 = -1 - $urandom_range(400);
    ev.words[0][0] = track(20, z0, 7);
    ev.words[1][0] = track(20, z0 - 1, 7);
    ev.words[2][0] = track(30, z0 - 2, 7);
    return ev;
  endfunction

  // Tracks around the quality and pT cuts of bank 0
  function automatic event_c cut_event(input string name);
    event_c ev = new_event(name);
    int qual_min = int'(banks[0].vtx_qual_min);
    int pt_min = int'(banks[0].vtx_pt_min);
    for (int row = 0; row < Rows; row++) begin
      for (int lane = 0; lane < TrackLanes; lane++) begin
        int choice = $urandom_range(3);
        int quality = choice == 0 && qual_min > 0 ? qual_min - 1 : qual_min;
        int pt = choice == 1 && pt_min > 0 ? pt_min - 1 : pt_min + $urandom_range(2);
        ev.words[row][lane] = track(pt, $urandom_range(1023) - 512, quality);
      end
    end
    return ev;
  endfunction

  function automatic event_c low_pt_event(input string name);
    event_c ev = new_event(name);
    for (int row = 0; row < Rows; row++) begin
      for (int lane = 0; lane < TrackLanes; lane++) begin
        ev.words[row][lane] =
            track($urandom_range(int'(banks[0].vtx_pt_min) - 1), $urandom_range(1023) - 512, 7);
      end
    end
    return ev;
  endfunction

  // Schedule, drive and check

  event_c events[$];
  int row_event[int];
  int vertex_event[int];
  int reset_start = -1;
  int reset_end = -1;
  int vertices_seen = 0;
  int vertices_wanted = 0;

  // Sequence numbers run on from first_seq, as the timebase counts every slot
  task automatic schedule(ref event_c list[$], input int first_deadline, input int gap_max,
                          input int epoch_mode, input int first_seq, output int next_deadline);
    int deadline = first_deadline;
    int seq = first_seq;
    foreach (list[i]) begin
      list[i].deadline = deadline;
      list[i].tag = '{
          seq: 3'(seq),
          epoch: epoch_mode < 0 ? 1'($urandom) : 1'(epoch_mode),
          slot: 10'($urandom),
          bx: 12'($urandom),
          orbit: 24'($urandom)
      };
      model_event(list[i], banks[list[i].tag.epoch]);
      seq++;
      deadline += SLOT_CLOCKS + ($urandom_range(3) == 0 ? $urandom_range(gap_max) : 0);
    end
    next_deadline = deadline;
  endtask

  function automatic void book(input int index);
    event_c ev = events[index];
    bit second_run = ev.deadline >= reset_end;
    for (int row = 0; row < Rows; row++) begin
      if (second_run || ev.deadline + T_ROW0 + row < reset_start) begin
        row_event[ev.deadline+T_ROW0+row] = index;
      end
    end
    if (second_run || ev.deadline + T_VERTEX < reset_start) begin
      vertex_event[ev.deadline+T_VERTEX] = index;
      vertices_wanted++;
    end
  endfunction

  int valid_count = 0;
  int frac_count = 0;
  int negative_count = 0;
  int edge_count = 0;

  initial begin
    event_c first[$];
    event_c second[$];
    int random_events;
    int next_deadline;
    int last_deadline;
    int last_cycle;
    int held;

    held = -1;
    if (!$value$plusargs("events=%d", random_events)) begin
      random_events = 30;
    end

    // Bank 0 with the register reset values, bank 1 with other cuts and a low saturation
    banks[0] = CFG_RESET;
    banks[1] = CFG_RESET;
    banks[1].vtx_qual_min = 3'($urandom_range(1, 5));
    banks[1].vtx_pt_min = 16'($urandom_range(2, 40));
    banks[1].vtx_pt_sat = 16'($urandom_range(41, 120));

    // First run: directed cases in bank 0, then random events in both banks, cut by a reset
    first.push_back(new_event("no tracks"));
    first.push_back(low_pt_event("below pT cut"));
    first.push_back(cut_event("at the cuts"));
    first.push_back(point_event("z0 -512", -512, 100, 7));
    first.push_back(point_event("z0 511", 511, 100, 7));
    first.push_back(one_bin_event("one bin", $urandom_range(127), -1));
    first.push_back(one_bin_event("one bin saturated", $urandom_range(127), 65535));
    first.push_back(tie_event("tie"));
    // Bin 16 gives equal windows at centres 15 to 17, on both sides of the first step of 16
    first.push_back(point_event("tie across scan steps", 16 * 8 - 512 + 3, 40, 5));
    first.push_back(two_point_event("tie within a scan step", 35 * 8 - 512, 45 * 8 - 512 + 7));
    first.push_back(floor_event("floor"));
    first.push_back(point_event("single negative", -1 - $urandom_range(500), 9, 1));
    schedule(first, 20, 0, 0, 0, next_deadline);
    begin
      event_c mixed[$];
      event_c edge_tie;
      // Equal weight at both ends of the range
      edge_tie = new_event("tie -512 and 511");
      edge_tie.words[0][0] = track(77, -512, 7);
      edge_tie.words[1][0] = track(77, 511, 7);
      mixed.push_back(edge_tie);
      for (int i = 0; i < random_events / 2; i++) begin
        mixed.push_back(random_event($sformatf("random %0d", i), FirstCounts[i%6]));
      end
      mixed.push_back(random_event("cut by reset", 300));
      schedule(mixed, next_deadline, 25, -1, first.size(), next_deadline);
      foreach (mixed[i]) first.push_back(mixed[i]);
    end

    reset_start = first[first.size()-1].deadline + T_ROW0 + 10 + $urandom_range(40);
    reset_end   = reset_start + 4;

    // Second run after the reset: maximum weights and random events, some back to back
    second.push_back(one_bin_event("full scale high", 127, 65535));
    second.push_back(one_bin_event("full scale low", 0, 65535));
    for (int i = 0; i < random_events / 2; i++) begin
      second.push_back(random_event($sformatf("after reset %0d", i), SecondCounts[i%5]));
    end
    banks[0].vtx_pt_sat   = 16'hFFFF;
    banks[0].vtx_qual_min = 3'd0;
    banks[0].vtx_pt_min   = 16'd0;
    schedule(second, reset_end + 40, 5, -1, 0, last_deadline);

    foreach (first[i]) events.push_back(first[i]);
    foreach (second[i]) events.push_back(second[i]);
    foreach (events[i]) book(i);
    last_cycle = last_deadline + T_VERTEX + 2 * SLOT_CLOCKS;
    if (last_cycle > WatchdogCycles) $fatal(1, "schedule longer than the watchdog");

    row_valid = 1'b0;
    row_index = '0;
    row_data  = '0;
    row_tag   = '0;
    sched     = '0;
    // The first run was modelled with the reset values in bank 0
    cfg[0]    = CFG_RESET;
    cfg[1]    = banks[1];

    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      rst_n = !(cycle < 3 || (cycle >= reset_start && cycle < reset_end));
      if (cycle == reset_end) cfg[0] = banks[0];
      row_valid = 1'b0;
      row_index = '0;
      row_data  = '0;
      if (row_event.exists(cycle)) begin
        automatic event_c ev = events[row_event[cycle]];
        automatic int row = cycle - ev.deadline - T_ROW0;
        row_valid = 1'b1;
        row_index = 6'(row);
        row_tag   = ev.tag;
        for (int link = 0; link < NumLinks; link++) row_data[link] = ev.words[row][link];
      end
      sched.vertex = '0;
      if (vertex_event.exists(cycle)) begin
        sched.vertex = '{pulse: 1'b1, tag: events[vertex_event[cycle]].tag};
      end

      @(negedge clk);
      if (!rst_n) held = -1;
      if (rst_n) begin
        checks++;
        if (vertex_valid !== vertex_event.exists(cycle)) begin
          fail(
              $sformatf(
              "cycle %0d: vertex_valid %b, want %b", cycle, vertex_valid, vertex_event.exists(cycle)
              ));
        end
        if (vertex_valid && vertex_event.exists(cycle)) begin
          automatic event_c ev = events[vertex_event[cycle]];
          held = vertex_event[cycle];
          vertices_seen++;
          checks += 2;
          if (vertex_tag !== ev.tag) begin
            fail($sformatf("%s: vertex tag %h want %h", ev.name, vertex_tag, ev.tag));
          end
          if (vertex !== ev.vertex) begin
            fail($sformatf(
                 "%s: vertex valid %b z %0d frac %b sum %0d, want valid %b z %0d frac %b sum %0d",
                 ev.name,
                 vertex.valid,
                 vertex.z,
                 vertex.frac,
                 vertex.sum_pt,
                 ev.vertex.valid,
                 ev.vertex.z,
                 ev.vertex.frac,
                 ev.vertex.sum_pt
                 ));
          end
          if (ev.vertex.valid) valid_count++;
          if (ev.vertex.frac) frac_count++;
          if (ev.vertex.valid && ev.vertex.z < 0 && ev.vertex.frac) negative_count++;
          if (ev.vertex.valid && (ev.centre == 1 || ev.centre == 126)) edge_count++;
        end else if (held >= 0) begin
          checks++;
          if (vertex !== events[held].vertex) begin
            fail($sformatf("cycle %0d: vertex of %s not held", cycle, events[held].name));
          end
        end
      end
      @(posedge clk);
      #0.5;
    end

    checks++;
    if (vertices_seen != vertices_wanted) begin
      fail($sformatf("%0d vertices seen, %0d wanted", vertices_seen, vertices_wanted));
    end
    checks++;
    if (valid_count == 0 || frac_count == 0 || negative_count == 0 || edge_count < 2
        || valid_count == vertices_seen) begin
      fail($sformatf(
           "no coverage: %0d valid, %0d fractional, %0d negative fractional, %0d at the edges",
           valid_count,
           frac_count,
           negative_count,
           edge_count
           ));
    end

    $display(
        "%0d events, %0d vertices, %0d valid, %0d fractional, %0d negative fractional, %0d at the edges",
        events.size(), vertices_seen, valid_count, frac_count, negative_count, edge_count);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS vertex_finder %s", LARGE ? "large" : "small");
      $finish;
    end else begin
      $display("FAIL vertex_finder %s", LARGE ? "large" : "small");
      $fatal(1, "vertex finder failed");
    end
  end

  // Watchdog
  initial begin
    #(2 * WatchdogCycles + 100);
    $display("FAIL vertex_finder watchdog");
    $fatal(1, "watchdog expired");
  end

endmodule
