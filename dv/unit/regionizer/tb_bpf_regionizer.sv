// Regionizer against a sequential model of the region store rules

module tb_bpf_regionizer;

  import bpf_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;
  localparam bit LARGE = BUILD == BUILD_LARGE;
  localparam bit FORWARD = BUILD == BUILD_FORWARD;
  localparam string BuildName = FORWARD ? "forward" : LARGE ? "large" : "small";

  localparam int NumLinks = num_links(BUILD);
  localparam int NumRegions = num_regions(BUILD);
  // Forward link map: hadronic clusters on links 0 to 3, EM clusters on links 4 and 5
  localparam int ForwardEmFirst = 4;
  localparam int Rows = PAYLOAD_WORDS;
  localparam int WatchdogCycles = 200000;
  // Percent of words that carry an object
  localparam int FirstOccupancy[5] = '{3, 15, 40, 70, 100};
  localparam int SecondOccupancy[4] = '{100, 50, 10, 30};

  // One event: input words, tag, timing and the model's result
  class event_c;
    bpf_word_t words[Rows][MAX_LINKS];
    bpf_tag_t tag;
    int deadline;
    string name;
    bpf_region_store_t store[MAX_REGIONS];
    bpf_region_report_t report[MAX_REGIONS];
    int evictions;
    // Clocks between this slot and the next beyond the minimum, random when negative
    int gap = -1;
    // Directed geometry: expected core region and copy count per input position, -1 if none
    int want_region[Rows][MAX_LINKS];
    int want_copies[Rows][MAX_LINKS];
    // Epoch of the tag and DISP_D0 of both banks while the rows are in, random when negative
    int epoch = -1;
    int disp_d0[2] = '{-1, -1};
    // Directed flags per input position, -1 if none, and d0 left as written
    int want_flag[Rows][MAX_LINKS];
    bit fixed_d0 = 1'b0;

    function new(string event_name);
      name = event_name;
      for (int row = 0; row < Rows; row++) begin
        for (int link = 0; link < MAX_LINKS; link++) begin
          words[row][link] = '0;
          want_region[row][link] = -1;
          want_copies[row][link] = -1;
          want_flag[row][link] = -1;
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
  bpf_region_store_t [NumRegions-1:0] store;
  logic store_valid;
  bpf_tag_t store_tag;
  bpf_region_report_t [NumRegions-1:0] report;

  always #1 clk = ~clk;

  bpf_regionizer #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i        (clk),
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
      .report_o     (report)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("error: %s", message);
    end
  endfunction

  // Model: geometry from the region tables

  function automatic int kind_of(input int link);
    if (FORWARD) return link < ForwardEmFirst ? 1 : 2;
    return int'(link_kind(BUILD, link));
  endfunction

  function automatic int capacity(input int kind);
    case (kind)
      0: return CAP_TRACK;
      1: return CAP_HAD;
      2: return CAP_EM;
      default: return CAP_MUON;
    endcase
  endfunction

  function automatic int wrapped(input int value);
    if (value < -720) return value + 1440;
    if (value > 719) return value - 1440;
    return value;
  endfunction

  // Eta row bands [low, high) of core and extended areas
  function automatic bit in_band(input int eta, input int low, input int high);
    return eta >= low && eta < high;
  endfunction

  function automatic bit eta_is_core(input int row, input int eta);
    if (!LARGE && !FORWARD) return 1'b1;
    if (FORWARD) begin
      case (row)
        0: return in_band(eta, -100000, 168);
        1: return in_band(eta, 168, 336);
        default: return in_band(eta, 336, 100000);
      endcase
    end
    case (row)
      0: return in_band(eta, -100000, -115);
      1: return in_band(eta, -115, 115);
      default: return in_band(eta, 115, 100000);
    endcase
  endfunction

  function automatic bit eta_is_extended(input int row, input int eta);
    if (!LARGE && !FORWARD) return 1'b1;
    if (FORWARD) begin
      case (row)
        0: return in_band(eta, -100000, 260);
        1: return in_band(eta, 76, 428);
        default: return in_band(eta, 244, 100000);
      endcase
    end
    case (row)
      0: return in_band(eta, -100000, -23);
      1: return in_band(eta, -207, 207);
      default: return in_band(eta, 23, 100000);
    endcase
  endfunction

  function automatic int sector_offset(input int sector, input int phi);
    int centre[3] = '{-480, 0, 480};
    return wrapped(wrapped(phi) - centre[sector]);
  endfunction

  function automatic bit is_core(input int region, input int eta, input int phi);
    int offset = sector_offset(region % 3, phi);
    return eta_is_core(region / 3, eta) && offset >= -240 && offset < 240;
  endfunction

  function automatic bit is_extended(input int region, input int eta, input int phi);
    int offset = sector_offset(region % 3, phi);
    return eta_is_extended(region / 3, eta) && offset >= -332 && offset < 332;
  endfunction

  function automatic int field(input bpf_word_t word, input int high, input int low);
    return int'((word >> low) & ((64'd1 << (high - low + 1)) - 1));
  endfunction

  function automatic int signed_field(input bpf_word_t word, input int high, input int low);
    int value = field(word, high, low);
    int width = high - low + 1;
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  // Displaced rule on the signed d0 of bits 10:0, with -1024 taken as 1023
  function automatic bit is_displaced(input bpf_word_t word, input int threshold);
    int d0 = signed_field(word, 10, 0);
    int magnitude = d0 < 0 ? -d0 : d0;
    if (magnitude > 1023) magnitude = 1023;
    return magnitude > threshold;
  endfunction

  // Store entry of a copy
  function automatic void put_entry(ref bpf_region_store_t store_entry, input int kind,
                                    input int slot, input bpf_word_t word, input int row,
                                    input int link, input bit core_copy, input int threshold);
    bpf_src_t src;
    bpf_phi_t phi;

    src = '{row: 6'(row), link: 4'(link)};
    phi = bpf_phi_t'(wrapped(signed_field(word, 35, 25)));
    case (kind)
      0: begin
        store_entry.trk[slot].valid = 1'b1;
        store_entry.trk[slot].core = core_copy;
        store_entry.trk[slot].src = src;
        store_entry.trk[slot].pt = word[62:47];
        store_entry.trk[slot].eta = word[46:36];
        store_entry.trk[slot].phi = phi;
        store_entry.trk[slot].z0 = word[24:15];
        store_entry.trk[slot].charge = word[14];
        store_entry.trk[slot].quality = word[13:11];
        store_entry.trk[slot].displaced = is_displaced(word, threshold);
      end
      1: begin
        store_entry.had[slot] = '{1'b1, core_copy, src, word[62:47], word[46:36], phi};
      end
      2: begin
        store_entry.em[slot] = '{1'b1, core_copy, src, word[62:47], word[46:36], phi};
      end
      default: begin
        store_entry.mu[slot] = '{
            1'b1,
            core_copy,
            src,
            word[62:47],
            word[46:36],
            phi,
            word[24],
            word[23:20]
        };
      end
    endcase
  endfunction

  // Copies of one kind in one region, one at a time in input position order
  function automatic void model_region(event_c ev, input int region, input int kind);
    int cap = capacity(kind);
    int nc = 0;
    int nh = 0;
    int trunc = 0;
    int drop = 0;
    int threshold = ev.disp_d0[ev.tag.epoch];

    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        bpf_word_t word = ev.words[row][link];
        int eta;
        int phi;

        if (kind_of(link) != kind || !word[63]) continue;
        eta = signed_field(word, 46, 36);
        phi = signed_field(word, 35, 25);
        if (is_core(region, eta, phi)) begin
          if (nc + nh < cap) begin
            put_entry(ev.store[region], kind, nc, word, row, link, 1'b1, threshold);
            nc++;
          end else if (nh > 0) begin
            put_entry(ev.store[region], kind, cap - nh, word, row, link, 1'b1, threshold);
            nc++;
            nh--;
            drop++;
            ev.evictions++;
          end else begin
            trunc++;
          end
        end else if (is_extended(region, eta, phi)) begin
          if (nc + nh < cap) begin
            put_entry(ev.store[region], kind, cap - 1 - nh, word, row, link, 1'b0, threshold);
            nh++;
          end else begin
            drop++;
          end
        end
      end
    end
    ev.report[region].core_trunc[kind] = DROP_COUNT_W'(trunc);
    ev.report[region].halo_drop[kind]  = DROP_COUNT_W'(drop);
    if (trunc > 0 || drop > 0) ev.report[region].overflow = 1'b1;
  endfunction

  function automatic void model_event(event_c ev);
    ev.evictions = 0;
    for (int region = 0; region < MAX_REGIONS; region++) begin
      ev.store[region]  = '0;
      ev.report[region] = '0;
    end
    for (int region = 0; region < NumRegions; region++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        model_region(ev, region, kind);
      end
    end
  endfunction

  // Stimulus

  function automatic bpf_word_t make_word(input int kind, input int pt, input int eta,
                                          input int phi);
    bpf_word_t word;
    word = {$urandom, $urandom};
    word[63] = 1'b1;
    word[62:47] = 16'(pt);
    word[46:36] = 11'(eta);
    word[35:25] = 11'(phi);
    return word;
  endfunction

  int edge_phi[] = '{
      -240,
      -241,
      240,
      239,
      -720,
      719,
      0,
      -332,
      331,
      332,
      -333,
      -148,
      -149,
      148,
      147,
      -628,
      -629,
      628,
      627,
      -721,
      720,
      -1024,
      1023,
      -480,
      480
  };
  int edge_eta[] = '{-115, -116, 115, 114, -207, -208, -23, -24, 23, 22, 207, 206, 0, -1024, 1023};
  int forward_edge_eta[] = '{
      0,
      503,
      167,
      168,
      335,
      336,
      259,
      260,
      75,
      76,
      427,
      428,
      243,
      244,
      -1,
      -1024,
      1023
  };

  // Offset eta of the forward build, mostly inside the calorimeters' range of 0 to 503
  function automatic int forward_random_eta();
    case ($urandom_range(
        9
    ))
      0, 1: return forward_edge_eta[$urandom_range(forward_edge_eta.size()-1)];
      2: return $urandom_range(2047) - 1024;
      default: return $urandom_range(503);
    endcase
  endfunction

  function automatic int random_eta();
    if (FORWARD) return forward_random_eta();
    case ($urandom_range(
        9
    ))
      0, 1: return edge_eta[$urandom_range(edge_eta.size()-1)];
      2: return $urandom_range(2047) - 1024;
      default: return LARGE ? $urandom_range(600) - 300 : $urandom_range(2047) - 1024;
    endcase
  endfunction

  function automatic int random_phi();
    case ($urandom_range(
        9
    ))
      0, 1: return edge_phi[$urandom_range(edge_phi.size()-1)];
      2: return $urandom_range(2047) - 1024;
      default: return $urandom_range(1439) - 720;
    endcase
  endfunction

  function automatic int random_pt();
    return $urandom_range(3) == 0 ? $urandom_range(65535) : $urandom_range(400);
  endfunction

  // Null words are zero, a few carry stray bits below the valid bit
  function automatic bpf_word_t null_word();
    return $urandom_range(9) == 0 ? {1'b0, 31'($urandom), $urandom} : '0;
  endfunction

  function automatic event_c random_event(input string name, input int percent);
    event_c ev = new(name);
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        if ($urandom_range(99) < percent) begin
          ev.words[row][link] = make_word(kind_of(link), random_pt(), random_eta(), random_phi());
        end else begin
          ev.words[row][link] = null_word();
        end
      end
    end
    return ev;
  endfunction

  // Phi points: value, core sector, number of sectors whose extended area holds it
  function automatic void phi_point(input int index, output int phi, output int sector,
                                    output int sectors);
    int table_phi[25] = '{
        -240,
        -241,
        240,
        239,
        -720,
        719,
        0,
        -332,
        331,
        332,
        -333,
        -148,
        -149,
        148,
        147,
        -628,
        -629,
        628,
        627,
        -721,
        720,
        -1024,
        1023,
        -480,
        480
    };
    int table_sector[25] = '{
        1,
        0,
        2,
        1,
        0,
        2,
        1,
        0,
        2,
        2,
        0,
        1,
        1,
        1,
        1,
        0,
        0,
        2,
        2,
        2,
        0,
        2,
        0,
        0,
        2
    };
    int table_count[25] = '{
        2,
        2,
        2,
        2,
        2,
        2,
        1,
        2,
        2,
        1,
        1,
        1,
        2,
        2,
        1,
        1,
        2,
        2,
        1,
        2,
        2,
        1,
        1,
        1,
        1
    };
    phi = table_phi[index];
    sector = table_sector[index];
    sectors = table_count[index];
  endfunction

  // Eta points of the large build: value, core row, number of rows whose extended band holds it
  function automatic void eta_point(input int index, output int eta, output int row,
                                    output int rows);
    int table_eta[15] = '{
        -115,
        -116,
        115,
        114,
        -207,
        -208,
        -23,
        -24,
        23,
        22,
        207,
        206,
        0,
        -1024,
        1023
    };
    int table_row[15] = '{1, 0, 2, 1, 0, 0, 1, 1, 1, 1, 2, 2, 1, 0, 2};
    int table_count[15] = '{2, 2, 2, 2, 2, 1, 1, 2, 2, 1, 1, 2, 1, 1, 1};
    eta  = table_eta[index];
    row  = LARGE ? table_row[index] : 0;
    rows = LARGE ? table_count[index] : 1;
  endfunction

  // Eta points of the forward build, worked out from the row table: both sides of every core and
  // extended edge, the ends of the range, and 259 and 244, which are in all three extended bands
  function automatic void forward_eta_point(input int index, output int eta, output int row,
                                            output int rows);
    int table_row  [17] = '{0, 2, 0, 1, 1, 2, 1, 1, 0, 0, 2, 2, 1, 1, 0, 0, 2};
    int table_count[17] = '{1, 1, 2, 2, 2, 2, 3, 2, 1, 2, 2, 1, 2, 3, 1, 1, 1};
    eta  = forward_edge_eta[index];
    row  = table_row[index];
    rows = table_count[index];
  endfunction

  // Every eta point with every phi point, 16 objects per event so that nothing overflows
  task automatic edge_events(ref event_c list[$]);
    event_c ev;
    int placed = 0;
    int count = FORWARD ? 17 : LARGE ? 15 : 3;
    // The track lanes, and every cluster lane of the forward build
    int lanes = FORWARD ? NumLinks : num_kind_links(BUILD, KIND_TRACK);

    for (int e = 0; e < count; e++) begin
      for (int p = 0; p < 25; p++) begin
        int eta, row, rows, phi, sector, sectors, slot_row, lane;
        if (FORWARD) begin
          forward_eta_point(e, eta, row, rows);
        end else begin
          eta_point(e, eta, row, rows);
        end
        phi_point(p, phi, sector, sectors);
        if (placed % 16 == 0) begin
          ev = new($sformatf("edges %0d", list.size()));
          list.push_back(ev);
        end
        slot_row = (placed % 16) / lanes * 3 + 1;
        lane = (placed % 16) % lanes;
        ev.words[slot_row][lane] = make_word(0, 100 + placed, eta, phi);
        ev.want_region[slot_row][lane] = 3 * row + sector;
        ev.want_copies[slot_row][lane] = rows * sectors;
        placed++;
      end
    end
  endtask

  // Point in the core of a region, away from every edge
  function automatic void region_centre(input int region, output int eta, output int phi);
    int row_eta[3] = '{-400, 0, 400};
    // Every forward eta in the core of row 1 is also in the halo of row 0 or row 2
    int forward_row_eta[3] = '{40, 252, 470};
    if (FORWARD) begin
      eta = forward_row_eta[region/3] + $urandom_range(40) - 20;
    end else begin
      eta = LARGE ? row_eta[region/3] + $urandom_range(40) - 20 : $urandom_range(2000) - 1000;
    end
    phi = -480 + 480 * (region % 3) + $urandom_range(100) - 50;
  endfunction

  // Every lane of every kind in one region core
  function automatic event_c full_event(input string name, input int region);
    event_c ev = new(name);
    ev.gap = 0;
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        int eta, phi;
        region_centre(region, eta, phi);
        ev.words[row][link] = make_word(kind_of(link), random_pt(), eta, phi);
      end
    end
    return ev;
  endfunction

  // Halo copies of a region first, its core copies later, so core copies evict halo copies
  function automatic event_c evict_event(input string name, input int region);
    event_c ev = new(name);
    int halo_rows = 20 + $urandom_range(20);
    ev.gap = 0;
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        int eta, phi;
        region_centre(region, eta, phi);
        if (row < halo_rows) begin
          // Inside the halo on the high phi side, in the core of the next sector
          phi = wrapped(-480 + 480 * (region % 3) + 240 + $urandom_range(91));
        end
        if ($urandom_range(99) < 80) begin
          ev.words[row][link] = make_word(kind_of(link), random_pt(), eta, phi);
        end
      end
    end
    return ev;
  endfunction

  // Track lanes in a region core with the given d0 values and their flags as the rule gives them,
  // and two tracks on a sector edge whose core copy and halo copy must carry the same flag
  function automatic event_c flag_event(
      input string name, input int epoch, input int bank_0, input int bank_1,
      input int d0_values[$], input int flags[$], input int halo_d0[2], input int halo_flags[2]);
    event_c ev = new(name);
    int track_lanes = num_kind_links(BUILD, KIND_TRACK);
    int grid_row = LARGE ? 1 : 0;

    ev.epoch = epoch;
    ev.disp_d0 = '{bank_0, bank_1};
    ev.fixed_d0 = 1'b1;
    foreach (d0_values[i]) begin
      int row = 2 + i / track_lanes;
      int lane = i % track_lanes;
      int eta, phi;
      region_centre(3 * grid_row + 1, eta, phi);
      ev.words[row][lane] = make_word(0, 50 + i, eta, phi);
      ev.words[row][lane][10:0] = 11'(d0_values[i]);
      ev.want_flag[row][lane] = flags[i];
    end

    // Phi 260 lies in the core of sector 2 and the halo of sector 1, eta 0 in one grid row
    for (int i = 0; i < 2; i++) begin
      int row = 40 + 3 * i;
      ev.words[row][0] = make_word(0, 90 + i, 0, 260);
      ev.words[row][0][10:0] = 11'(halo_d0[i]);
      ev.want_flag[row][0] = halo_flags[i];
      ev.want_region[row][0] = 3 * grid_row + 2;
      ev.want_copies[row][0] = 2;
    end
    return ev;
  endfunction

  // Flag values worked out by hand from the rule, checked beside the model's
  task automatic flag_events(ref event_c list[$]);
    event_c ev;
    int swap_d0[$] = '{11, 499, 500, 501, -500, -501, 10, -1024};

    ev = flag_event(
        "flags at 10",
        1,
        1023,
        10,
        '{-1024, -1023, 1023, 9, 10, 11, -9, -10, -11, 0},
        '{1, 1, 1, 0, 0, 1, 0, 0, 1, 0},
        '{11, -10},
        '{1, 0}
    );
    list.push_back(ev);
    ev = flag_event(
        "flags at 1023",
        0,
        1023,
        10,
        '{-1024, -1023, 1023, 1022, -1022, 0, 1, -1},
        '{0, 0, 0, 0, 0, 0, 0, 0},
        '{1023, -1024},
        '{0, 0}
    );
    list.push_back(ev);
    ev = flag_event(
        "flags at 1022",
        1,
        1023,
        1022,
        '{-1024, -1023, 1023, 1022, -1022, 1021},
        '{1, 1, 1, 0, 0, 0},
        '{-1023, 1022},
        '{1, 0}
    );
    list.push_back(ev);
    ev = flag_event(
        "flags at 0",
        0,
        0,
        1022,
        '{0, 1, -1, -1024, 1023, 2},
        '{0, 1, 1, 1, 1, 1},
        '{-1, 0},
        '{1, 0}
    );
    list.push_back(ev);

    // Back-to-back events whose epochs differ and whose banks hold different thresholds
    for (int i = 0; i < 3; i++) begin
      if (i % 2 == 0) begin
        ev = flag_event(
            $sformatf(
                "epoch swap %0d", i
            ),
            1,
            10,
            500,
            swap_d0,
            '{0, 0, 0, 1, 0, 1, 0, 1},
            '{501, 11},
            '{1, 0}
        );
      end else begin
        ev = flag_event(
            $sformatf(
                "epoch swap %0d", i
            ),
            0,
            10,
            500,
            swap_d0,
            '{1, 1, 1, 1, 1, 1, 0, 1},
            '{501, 11},
            '{1, 1}
        );
      end
      ev.gap = 0;
      list.push_back(ev);
    end
  endtask

  // Schedule, drive and check

  event_c events[$];
  int row_event[int];
  int store_event[int];
  int reset_start = -1;
  int reset_end = -1;
  int stores_seen = 0;
  int stores_wanted = 0;

  int disp_edge_percent;

  function automatic int random_threshold();
    case ($urandom_range(
        5
    ))
      0, 1: return 1023;
      2: return 10;
      3: return 0;
      default: return $urandom_range(1023);
    endcase
  endfunction

  // Values on both sides of the threshold, and the ends of the range
  function automatic int edge_d0(input int threshold);
    int d0;
    case ($urandom_range(
        9
    ))
      0: d0 = threshold - 1;
      1: d0 = threshold;
      2: d0 = threshold + 1;
      3: d0 = 1 - threshold;
      4: d0 = -threshold;
      5: d0 = -threshold - 1;
      6: d0 = -1024;
      7: d0 = -1023;
      8: d0 = 1023;
      default: d0 = 0;
    endcase
    return d0 < -1024 || d0 > 1023 ? 0 : d0;
  endfunction

  // A random bank change comes only while the event before uses the other bank, as after a commit
  task automatic schedule(ref event_c list[$], input int first_deadline, input int gaps_max,
                          output int next_deadline);
    int deadline = first_deadline;
    int seq = 0;
    int bank[2] = '{1023, 1023};
    int last_epoch = -1;
    foreach (list[i]) begin
      int epoch = list[i].epoch >= 0 ? list[i].epoch : int'($urandom_range(1));
      list[i].deadline = deadline;
      list[i].tag = '{
          seq: 3'(seq),
          epoch: 1'(epoch),
          slot: 10'($urandom),
          bx: 12'($urandom),
          orbit: 24'($urandom)
      };
      if (list[i].disp_d0[0] >= 0) begin
        bank = list[i].disp_d0;
      end else if (epoch != last_epoch && $urandom_range(1) == 0) begin
        bank[epoch] = random_threshold();
      end
      list[i].disp_d0 = bank;
      last_epoch = epoch;
      if (!list[i].fixed_d0) begin
        for (int row = 0; row < Rows; row++) begin
          for (int link = 0; link < NumLinks; link++) begin
            if (kind_of(link) == 0 && $urandom_range(99) < disp_edge_percent) begin
              list[i].words[row][link][10:0] = 11'(edge_d0(bank[epoch]));
            end
          end
        end
      end
      model_event(list[i]);
      seq++;
      if (list[i].gap >= 0) begin
        deadline += SLOT_CLOCKS + list[i].gap;
      end else begin
        deadline += SLOT_CLOCKS + ($urandom_range(3) == 0 ? $urandom_range(gaps_max) : 0);
      end
    end
    next_deadline = deadline;
  endtask

  // Rows and strobes of the first run stop at the reset, the second run starts after it
  function automatic void book(input int index);
    event_c ev = events[index];
    bit second_run = ev.deadline >= reset_end;
    for (int row = 0; row < Rows; row++) begin
      if (second_run || ev.deadline + T_ROW0 + row < reset_start) begin
        row_event[ev.deadline+T_ROW0+row] = index;
      end
    end
    if (second_run || ev.deadline + T_STORE < reset_start) begin
      store_event[ev.deadline+T_STORE] = index;
      stores_wanted++;
    end
  endfunction

  // Every input object is a stored core copy in one region or a counted core truncation
  function automatic void check_accounting(event_c ev);
    int core_seen[Rows][MAX_LINKS];
    int copies_seen[Rows][MAX_LINKS];
    int region_seen[Rows][MAX_LINKS];
    int objects[NUM_KINDS];
    int stored[NUM_KINDS];
    int truncated[NUM_KINDS];

    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < MAX_LINKS; link++) begin
        core_seen[row][link]   = 0;
        copies_seen[row][link] = 0;
        region_seen[row][link] = -1;
      end
    end
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      objects[kind] = 0;
      stored[kind] = 0;
      truncated[kind] = 0;
    end
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (ev.words[row][link][63]) objects[kind_of(link)]++;
      end
    end

    for (int region = 0; region < NumRegions; region++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        truncated[kind] += int'(report[region].core_trunc[kind]);
      end
      for (int slot = 0; slot < CAP_TRACK; slot++) begin
        bpf_trk_t entry = store[region].trk[slot];
        if (!entry.valid) continue;
        copies_seen[entry.src.row][entry.src.link]++;
        if (entry.core) begin
          core_seen[entry.src.row][entry.src.link]++;
          region_seen[entry.src.row][entry.src.link] = region;
          stored[0]++;
        end
      end
      for (int slot = 0; slot < CAP_HAD + CAP_EM; slot++) begin
        bpf_calo_t entry = slot < CAP_HAD ? store[region].had[slot] :
            store[region].em[slot-CAP_HAD];
        if (!entry.valid) continue;
        copies_seen[entry.src.row][entry.src.link]++;
        if (entry.core) begin
          core_seen[entry.src.row][entry.src.link]++;
          region_seen[entry.src.row][entry.src.link] = region;
          stored[slot<CAP_HAD?1 : 2]++;
        end
      end
      for (int slot = 0; slot < CAP_MUON; slot++) begin
        if (store[region].mu[slot].valid && store[region].mu[slot].core) stored[3]++;
        if (store[region].mu[slot].valid && store[region].mu[slot].core)
          core_seen[store[region].mu[slot].src.row][store[region].mu[slot].src.link]++;
      end
    end

    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      checks++;
      if (stored[kind] + truncated[kind] != objects[kind]) begin
        fail($sformatf(
             "%s kind %0d: %0d stored core copies + %0d truncations != %0d objects",
             ev.name,
             kind,
             stored[kind],
             truncated[kind],
             objects[kind]
             ));
      end
    end
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < MAX_LINKS; link++) begin
        checks++;
        if (core_seen[row][link] > 1) begin
          fail($sformatf(
               "%s object %0d/%0d stored as core in %0d regions",
               ev.name,
               row,
               link,
               core_seen[row][link]
               ));
        end
        if (ev.want_copies[row][link] >= 0) begin
          checks++;
          if (copies_seen[row][link] != ev.want_copies[row][link]
              || region_seen[row][link] != ev.want_region[row][link]) begin
            fail($sformatf(
                 "%s object %0d/%0d phi %0d eta %0d: %0d copies core region %0d, want %0d copies core region %0d",
                 ev.name,
                 row,
                 link,
                 signed_field(
                     ev.words[row][link], 35, 25
                 ),
                 signed_field(
                     ev.words[row][link], 46, 36
                 ),
                 copies_seen[row][link],
                 region_seen[row][link],
                 ev.want_copies[row][link],
                 ev.want_region[row][link]
                 ));
          end
        end
      end
    end
  endfunction

  function automatic void compare_store(event_c ev, input string when);
    for (int region = 0; region < NumRegions; region++) begin
      checks++;
      if (store[region] !== ev.store[region]) begin
        for (int slot = 0; slot < CAP_TRACK; slot++) begin
          if (store[region].trk[slot] !== ev.store[region].trk[slot]) begin
            fail($sformatf(
                 "%s %s region %0d track slot %0d: got %h want %h",
                 ev.name,
                 when,
                 region,
                 slot,
                 store[region].trk[slot],
                 ev.store[region].trk[slot]
                 ));
          end
        end
        for (int slot = 0; slot < CAP_HAD; slot++) begin
          if (store[region].had[slot] !== ev.store[region].had[slot]) begin
            fail($sformatf(
                 "%s %s region %0d hadronic slot %0d: got %h want %h",
                 ev.name,
                 when,
                 region,
                 slot,
                 store[region].had[slot],
                 ev.store[region].had[slot]
                 ));
          end
        end
        for (int slot = 0; slot < CAP_EM; slot++) begin
          if (store[region].em[slot] !== ev.store[region].em[slot]) begin
            fail($sformatf(
                 "%s %s region %0d EM slot %0d: got %h want %h",
                 ev.name,
                 when,
                 region,
                 slot,
                 store[region].em[slot],
                 ev.store[region].em[slot]
                 ));
          end
        end
        for (int slot = 0; slot < CAP_MUON; slot++) begin
          if (store[region].mu[slot] !== ev.store[region].mu[slot]) begin
            fail($sformatf(
                 "%s %s region %0d muon slot %0d: got %h want %h",
                 ev.name,
                 when,
                 region,
                 slot,
                 store[region].mu[slot],
                 ev.store[region].mu[slot]
                 ));
          end
        end
      end
    end
  endfunction

  int overflow_events = 0;
  int eviction_events = 0;
  int displaced_copies = 0;
  int displaced_halo_copies = 0;
  int directed_flags = 0;

  // Directed flags of every copy, and every directed track stored at least once
  function automatic void check_flags(event_c ev);
    int copies[Rows][MAX_LINKS];

    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < MAX_LINKS; link++) copies[row][link] = 0;
    end
    for (int region = 0; region < NumRegions; region++) begin
      for (int slot = 0; slot < CAP_TRACK; slot++) begin
        bpf_trk_t entry = store[region].trk[slot];
        int want;
        if (!entry.valid) continue;
        if (entry.displaced) displaced_copies++;
        if (entry.displaced && !entry.core) displaced_halo_copies++;
        want = ev.want_flag[entry.src.row][entry.src.link];
        if (want < 0) continue;
        copies[entry.src.row][entry.src.link]++;
        directed_flags++;
        checks++;
        if (int'(entry.displaced) != want) begin
          fail($sformatf(
               "%s region %0d %s copy of %0d/%0d, d0 %0d at DISP_D0 %0d: flag %b, want %0d",
               ev.name,
               region,
               entry.core ? "core" : "halo",
               entry.src.row,
               entry.src.link,
               signed_field(
                   ev.words[entry.src.row][entry.src.link], 10, 0
               ),
               ev.disp_d0[ev.tag.epoch],
               entry.displaced,
               want
               ));
        end
      end
    end
    for (int row = 0; row < Rows; row++) begin
      for (int link = 0; link < MAX_LINKS; link++) begin
        if (ev.want_flag[row][link] >= 0) begin
          checks++;
          if (copies[row][link] == 0)
            fail($sformatf("%s track %0d/%0d not stored", ev.name, row, link));
        end
      end
    end
  endfunction

  function automatic void check_store(event_c ev);
    checks++;
    if (store_tag !== ev.tag) begin
      fail($sformatf("%s: store tag %h want %h", ev.name, store_tag, ev.tag));
    end
    for (int region = 0; region < NumRegions; region++) begin
      checks++;
      if (report[region] !== ev.report[region]) begin
        fail($sformatf(
             "%s region %0d: report %h want %h", ev.name, region, report[region], ev.report[region]
             ));
      end
      if (ev.report[region].overflow) overflow_events++;
    end
    if (ev.evictions > 0) eviction_events++;
    compare_store(ev, "at strobe");
    check_accounting(ev);
    check_flags(ev);
  endfunction

  initial begin
    event_c first[$];
    event_c second[$];
    int random_events;
    int next_deadline;
    int reset_deadline;
    int last_cycle;
    int shown;
    int shown_until;

    shown = -1;
    shown_until = -1;
    if (!$value$plusargs("events=%d", random_events)) begin
      random_events = 24;
    end
    if (!$value$plusargs("disp_edge_percent=%d", disp_edge_percent)) begin
      disp_edge_percent = 15;
    end

    // First run: directed cases between random events, ended by a reset during rows
    first.push_back(random_event("empty", 0));
    edge_events(first);
    first.push_back(random_event("sparse", 5));
    first.push_back(full_event("full 1", 1));
    first.push_back(full_event("full 1 again", 1));
    first.push_back(full_event("full 0", 0));
    // Halo copies of a full middle row reach both outer rows
    if (FORWARD) begin
      first.push_back(full_event("full 4", 4));
      first.push_back(full_event("full 4 again", 4));
    end
    first.push_back(random_event("after full", 20));
    if (has_tracks(BUILD)) flag_events(first);
    for (int region = 0; region < NumRegions; region++) begin
      first.push_back(evict_event($sformatf("evict %0d", region), region));
    end
    for (int i = 0; i < random_events / 2; i++) begin
      first.push_back(random_event($sformatf("random %0d", i), FirstOccupancy[i%5]));
    end
    first.push_back(random_event("cut by reset", 50));
    schedule(first, 20, 30, next_deadline);

    reset_start = first[first.size()-1].deadline + T_ROW0 + 20 + $urandom_range(20);
    reset_end   = reset_start + 5;

    // Second run after the reset, starting over from sequence number 0
    for (int i = 0; i < random_events / 2; i++) begin
      second.push_back(random_event($sformatf("after reset %0d", i), SecondOccupancy[i%4]));
    end
    second.push_back(full_event("full 2", NumRegions - 1));
    second.push_back(full_event("full 2 again", NumRegions - 1));
    second.push_back(random_event("last", 25));
    schedule(second, reset_end + 30, 10, reset_deadline);

    foreach (first[i]) events.push_back(first[i]);
    foreach (second[i]) events.push_back(second[i]);
    foreach (events[i]) book(i);
    last_cycle = reset_deadline + T_STORE + 2 * SLOT_CLOCKS;
    if (last_cycle > WatchdogCycles) $fatal(1, "schedule longer than the watchdog");

    row_valid = 1'b0;
    row_index = '0;
    row_data  = '0;
    row_tag   = '0;
    sched     = '0;
    cfg       = {CFG_RESET, CFG_RESET};

    for (int cycle = 0; cycle <= last_cycle; cycle++) begin
      // Inputs of this clock
      rst_n = !(cycle < 3 || (cycle >= reset_start && cycle < reset_end));
      row_valid = 1'b0;
      row_index = '0;
      row_data = '0;
      if (row_event.exists(cycle)) begin
        automatic event_c ev = events[row_event[cycle]];
        automatic int row = cycle - ev.deadline - T_ROW0;
        row_valid = 1'b1;
        row_index = 6'(row);
        row_tag   = ev.tag;
        for (int link = 0; link < NumLinks; link++) row_data[link] = ev.words[row][link];
        for (int bank = 0; bank < 2; bank++) cfg[bank].disp_d0 = D0_MAG_W'(ev.disp_d0[bank]);
      end
      sched.store = '0;
      if (store_event.exists(cycle)) begin
        sched.store = '{pulse: 1'b1, tag: events[store_event[cycle]].tag};
      end

      // Outputs of this clock
      @(negedge clk);
      if (cycle >= reset_start && cycle < reset_end) begin
        shown_until = -1;
      end
      if (rst_n) begin
        checks++;
        if (store_valid !== store_event.exists(cycle)) begin
          fail($sformatf(
               "cycle %0d: store_valid %b, want %b", cycle, store_valid, store_event.exists(cycle)
               ));
        end
        if (store_valid && store_event.exists(cycle)) begin
          shown = store_event[cycle];
          shown_until = cycle + SLOT_CLOCKS - 1;
          stores_seen++;
          check_store(events[shown]);
        end else if (cycle <= shown_until) begin
          compare_store(events[shown], $sformatf(
                        "%0d clocks after the strobe", cycle + SLOT_CLOCKS - 1 - shown_until));
        end
      end
      @(posedge clk);
      #0.5;
    end

    checks++;
    if (stores_seen != stores_wanted) begin
      fail($sformatf("%0d stores seen, %0d wanted", stores_seen, stores_wanted));
    end
    checks++;
    if (has_tracks(BUILD) && (displaced_halo_copies == 0 || directed_flags == 0)) begin
      fail($sformatf(
           "no coverage: %0d displaced halo copies, %0d directed flags",
           displaced_halo_copies,
           directed_flags
           ));
    end
    checks++;
    if (overflow_events == 0 || eviction_events == 0) begin
      fail($sformatf(
           "no coverage: %0d overflowing regions, %0d events with evictions",
           overflow_events,
           eviction_events
           ));
    end

    $display("%0d events, %0d stores, %0d overflowing regions, %0d events with evictions",
             events.size(), stores_seen, overflow_events, eviction_events);
    $display("%0d displaced copies, %0d of them in halos, %0d directed flags checked",
             displaced_copies, displaced_halo_copies, directed_flags);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS regionizer %s", BuildName);
      $finish;
    end else begin
      $display("FAIL regionizer %s", BuildName);
      $fatal(1, "regionizer failed");
    end
  end

  // Watchdog
  initial begin
    #(2 * WatchdogCycles + 100);
    $display("FAIL regionizer watchdog");
    $fatal(1, "watchdog expired");
  end

endmodule
