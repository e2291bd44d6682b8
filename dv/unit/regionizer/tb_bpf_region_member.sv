// Region membership of one lane against the region edges of the interface

module tb_bpf_region_member;
  import bpf_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;
  localparam bit LARGE = BUILD == BUILD_LARGE;
  localparam bit FORWARD = BUILD == BUILD_FORWARD;
  localparam string BuildName = FORWARD ? "forward" : LARGE ? "large" : "small";

  localparam int NumRegions = num_regions(BUILD);
  localparam int NumRows = num_eta_rows(BUILD);
  localparam int Latency = 1;
  localparam int EtaLow = -(1 << (ETA_W - 1));
  localparam int EtaHigh = (1 << (ETA_W - 1)) - 1;
  localparam int PhiLow = -(1 << (PHI_W - 1));
  localparam int PhiHigh = (1 << (PHI_W - 1)) - 1;
  localparam int RandomObjects = 40000;

  // Region edges as the interface tables give them, kept apart from the package constants
  localparam int PhiPeriod = 1440;
  localparam int PhiFirst = -720;
  localparam int PhiLast = 719;
  localparam int CoreReach = 240;
  localparam int ExtendedReach = 332;
  localparam int SectorCentre[3] = '{-480, 0, 480};
  localparam int CoreLow[3] = '{EtaLow, -115, 115};
  localparam int CoreHigh[3] = '{-115, 115, EtaHigh + 1};
  localparam int ExtendedLow[3] = '{EtaLow, -207, 23};
  localparam int ExtendedHigh[3] = '{-23, 207, EtaHigh + 1};
  localparam int ForwardCoreLow[3] = '{EtaLow, 168, 336};
  localparam int ForwardCoreHigh[3] = '{168, 336, EtaHigh + 1};
  localparam int ForwardExtendedLow[3] = '{EtaLow, 76, 244};
  localparam int ForwardExtendedHigh[3] = '{260, 428, EtaHigh + 1};
  // Offset eta range of the forward calorimeters
  localparam int ForwardEtaLast = 503;

  typedef struct {
    int eta;
    int phi;
  } object_t;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      valid = 1'b0;
  bpf_eta_t                  eta = '0;
  bpf_phi_t                  phi = '0;
  bpf_phi_t                  phi_out;
  logic     [NumRegions-1:0] core;
  logic     [NumRegions-1:0] halo;

  always #1 clk = ~clk;

  bpf_region_member #(
      .BUILD(BUILD)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .eta_i  (eta),
      .phi_i  (phi),
      .phi_o  (phi_out),
      .core_o (core),
      .halo_o (halo)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;
  object_t     in_flight        [         $];
  bit          valid_line       [         $];

  // Seen per region, and phi values wrapped from each side
  int unsigned core_seen        [NumRegions];
  int unsigned halo_seen        [NumRegions];
  int unsigned four_copies = 0;
  int unsigned six_copies = 0;
  int unsigned three_rows = 0;
  int unsigned wrapped_up = 0;
  int unsigned wrapped_down = 0;

  int          eta_probes       [         $];
  int          phi_probes       [         $];

  function automatic void report(string what);
    errors++;
    if (errors <= 30) $display("error: %s", what);
  endfunction

  // Reference from the region tables of the interface

  function automatic int modulo(int value, int period);
    int rest = value % period;
    return rest < 0 ? rest + period : rest;
  endfunction

  // Any phi into -720 to 719, which for an 11-bit input is the single wrap of the interface
  function automatic int phi_wrap(int value);
    return modulo(value - PhiFirst, PhiPeriod) + PhiFirst;
  endfunction

  // Eta bands [low, high) of the core and extended areas of a row
  function automatic int eta_band(bit extended, bit high_end, int row);
    if (NumRows == 1) return high_end ? EtaHigh + 1 : EtaLow;
    if (FORWARD && extended) return high_end ? ForwardExtendedHigh[row] : ForwardExtendedLow[row];
    if (FORWARD) return high_end ? ForwardCoreHigh[row] : ForwardCoreLow[row];
    if (extended) return high_end ? ExtendedHigh[row] : ExtendedLow[row];
    return high_end ? CoreHigh[row] : CoreLow[row];
  endfunction

  function automatic bit inside_area(bit extended, int region, int eta_value, int phi_value);
    int low = eta_band(extended, 1'b0, region / 3);
    int high = eta_band(extended, 1'b1, region / 3);
    int reach = extended ? ExtendedReach : CoreReach;
    int offset = phi_wrap(phi_value - SectorCentre[region%3]);
    return eta_value >= low && eta_value < high && offset >= -reach && offset < reach;
  endfunction

  function automatic void expect_object(object_t object);
    logic [NumRegions-1:0] want_core;
    logic [NumRegions-1:0] want_halo;
    int copies;
    int want_phi = phi_wrap(object.phi);
    string text = $sformatf("eta %0d phi %0d", object.eta, object.phi);

    for (int region = 0; region < NumRegions; region++) begin
      want_core[region] = inside_area(1'b0, region, object.eta, object.phi);
      want_halo[region] = inside_area(1'b1, region, object.eta, object.phi) && !want_core[region];
    end

    checks++;
    if ($countones(want_core) != 1) begin
      report($sformatf("%s: reference gives %0d core regions", text, $countones(want_core)));
    end
    if (int'(phi_out) != want_phi)
      report($sformatf("%s: phi_o %0d, want %0d", text, phi_out, want_phi));
    if (core !== want_core) report($sformatf("%s: core_o %b, want %b", text, core, want_core));
    if (halo !== want_halo) report($sformatf("%s: halo_o %b, want %b", text, halo, want_halo));

    for (int region = 0; region < NumRegions; region++) begin
      if (want_core[region]) core_seen[region]++;
      if (want_halo[region]) halo_seen[region]++;
    end
    copies = $countones(want_core) + $countones(want_halo);
    if (copies == 4) four_copies++;
    if (copies == 6) six_copies++;
    if (object.eta >= eta_band(1'b1, 1'b0, 2) && object.eta < eta_band(1'b1, 1'b1, 0)) begin
      three_rows++;
    end
    if (object.phi < PhiFirst) wrapped_up++;
    if (object.phi > PhiLast) wrapped_down++;
  endfunction

  // Stimulus

  // Output check of the object sent Latency clocks ago, then the inputs of the next clock
  task automatic drive(bit object_valid, object_t object);
    @(negedge clk);
    valid_line.push_back(object_valid);
    if (valid_line.size() > Latency) begin
      if (valid_line.pop_front()) expect_object(in_flight.pop_front());
    end
    valid = object_valid;
    eta   = bpf_eta_t'(object.eta);
    phi   = bpf_phi_t'(object.phi);
    if (object_valid) in_flight.push_back(object);
  endtask

  task automatic send(int eta_value, int phi_value);
    object_t object;
    object = '{eta_value, phi_value};
    drive(1'b1, object);
  endtask

  task automatic idle();
    object_t object;
    object = '{
        $urandom_range(EtaHigh - EtaLow) + EtaLow,
        $urandom_range(PhiHigh - PhiLow) + PhiLow
    };
    drive(1'b0, object);
  endtask

  function automatic void add_probe(ref int probes[$], input int value, input int low,
                                    input int high);
    if (value >= low && value <= high && !(value inside {probes})) probes.push_back(value);
  endfunction

  // Both sides of every row edge, and the ends and middles of the range
  function automatic void make_eta_probes();
    for (int row = 0; row < NumRows; row++) begin
      for (int extended = 0; extended < 2; extended++) begin
        for (int high_end = 0; high_end < 2; high_end++) begin
          int edge_value = eta_band(extended[0], high_end[0], row);
          for (int step = -1; step <= 1; step++) begin
            add_probe(eta_probes, edge_value + step, EtaLow, EtaHigh);
          end
        end
      end
    end
    add_probe(eta_probes, 0, EtaLow, EtaHigh);
    add_probe(eta_probes, -600, EtaLow, EtaHigh);
    add_probe(eta_probes, 600, EtaLow, EtaHigh);
    if (FORWARD) begin
      add_probe(eta_probes, ForwardEtaLast, EtaLow, EtaHigh);
      add_probe(eta_probes, ForwardEtaLast + 1, EtaLow, EtaHigh);
      add_probe(eta_probes, 252, EtaLow, EtaHigh);
    end
  endfunction

  // Both sides of every core and halo edge of every sector, at the edge itself and at its
  // aliases a period away, so that edges are also reached through the input wrap
  function automatic void make_phi_probes();
    for (int sector = 0; sector < 3; sector++) begin
      for (int extended = 0; extended < 2; extended++) begin
        int reach = extended != 0 ? ExtendedReach : CoreReach;
        for (int side = -1; side <= 1; side += 2) begin
          int edge_value = phi_wrap(SectorCentre[sector] + side * reach);
          for (int alias_shift = -1; alias_shift <= 1; alias_shift++) begin
            for (int step = -1; step <= 1; step++) begin
              add_probe(phi_probes, edge_value + alias_shift * PhiPeriod + step, PhiLow, PhiHigh);
            end
          end
        end
      end
    end
    add_probe(phi_probes, PhiFirst - 1, PhiLow, PhiHigh);
    add_probe(phi_probes, PhiLast + 1, PhiLow, PhiHigh);
    add_probe(phi_probes, PhiLow, PhiLow, PhiHigh);
    add_probe(phi_probes, PhiHigh, PhiLow, PhiHigh);
  endfunction

  initial begin
    make_eta_probes();
    make_phi_probes();
    $display("%0d eta probes, %0d phi probes", eta_probes.size(), phi_probes.size());

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every phi value on every eta probe
    foreach (eta_probes[i]) begin
      for (int phi_value = PhiLow; phi_value <= PhiHigh; phi_value++) begin
        send(eta_probes[i], phi_value);
      end
    end

    // Every eta value on every phi probe
    foreach (phi_probes[i]) begin
      for (int eta_value = EtaLow; eta_value <= EtaHigh; eta_value++) begin
        send(eta_value, phi_probes[i]);
      end
    end

    // Random objects with gaps, near the edges and anywhere
    for (int n = 0; n < RandomObjects; n++) begin
      int eta_value;
      int phi_value;
      if ($urandom_range(3) == 0) idle();
      eta_value = $urandom_range(1) == 1 ? eta_probes[$urandom_range(eta_probes.size()-1)] :
          $urandom_range(EtaHigh - EtaLow) + EtaLow;
      // Most forward clusters lie in the calorimeters' range
      if (FORWARD && $urandom_range(1) == 1) eta_value = $urandom_range(ForwardEtaLast);
      phi_value = $urandom_range(1) == 1 ? phi_probes[$urandom_range(phi_probes.size()-1)] :
          $urandom_range(PhiHigh - PhiLow) + PhiLow;
      send(eta_value, phi_value);
    end
    repeat (Latency + 1) idle();

    // Every region must have shown a core and a halo copy, and the wrap both ways
    checks++;
    for (int region = 0; region < NumRegions; region++) begin
      if (core_seen[region] == 0 || halo_seen[region] == 0) begin
        report($sformatf(
               "no coverage: region %0d saw %0d core and %0d halo copies",
               region,
               core_seen[region],
               halo_seen[region]
               ));
      end
    end
    if (wrapped_up == 0 || wrapped_down == 0 || (NumRows == 3 && four_copies == 0)) begin
      report($sformatf(
             "no coverage: %0d wrapped up, %0d wrapped down, %0d objects in four regions",
             wrapped_up,
             wrapped_down,
             four_copies
             ));
    end
    if (FORWARD && (six_copies == 0 || three_rows == 0)) begin
      report($sformatf(
             "no coverage: %0d objects in six regions, %0d in three rows", six_copies, three_rows));
    end

    $display("%0d objects in four regions, %0d in six, %0d in three rows", four_copies, six_copies,
             three_rows);
    $display("%0d wrapped up, %0d wrapped down", wrapped_up, wrapped_down);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS region member %s", BuildName);
      $finish;
    end else begin
      $display("FAIL region member %s", BuildName);
      $fatal(1, "region member failed");
    end
  end

endmodule
