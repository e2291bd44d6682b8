// Candidates, ranks and cluster centres for the event objects testbenches

package bpf_objects_tb_pkg;
  import bpf_pkg::*;

  localparam int unsigned Ranks = 2 * FRAME_WORDS;
  localparam int PtMax = (1 << PT_W) - 1;
  localparam int EtaMax = (1 << (ETA_W - 1)) - 1;
  localparam int EtaMin = -(1 << (ETA_W - 1));

  // Coordinates and candidate words, also used by the formal harness
  function automatic int wrap_phi(input int phi);
    if (phi > PHI_MAX) return phi - PHI_PERIOD;
    if (phi < PHI_MIN) return phi + PHI_PERIOD;
    return phi;
  endfunction

  function automatic int clamp_eta(input int eta);
    if (eta > EtaMax) return EtaMax;
    if (eta < EtaMin) return EtaMin;
    return eta;
  endfunction

  function automatic bpf_cand_t cand_word(input bpf_pt_t pt, input bpf_eta_t eta,
                                          input bpf_phi_t phi, input bpf_pid_e pid,
                                          input logic charge);
    bpf_cand_t cand;
    cand        = '0;
    cand.valid  = 1'b1;
    cand.pt     = pt;
    cand.eta    = eta;
    cand.phi    = phi;
    cand.pid    = pid;
    cand.charge = charge;
    return cand;
  endfunction

  // A pid of 0 gets a random one when the candidate is made
  typedef struct {
    int pt;
    int eta;
    int phi;
    int pid;
  } point_t;

  function automatic int pick(input int values[$]);
    return values[$urandom_range(values.size()-1)];
  endfunction

  // Points
  function automatic point_t point(input int pt, input int eta, input int phi, input int pid = 0);
    point_t result;
    result.pt  = pt;
    result.eta = clamp_eta(eta);
    result.phi = wrap_phi(phi);
    result.pid = pid;
    return result;
  endfunction

  // The plain point keeps pT as given, and the candidate word takes its low 16 bits
  function automatic point_t saturated_point(input int pt, input int eta, input int phi,
                                             input int pid = 0);
    return point(pt < 0 ? 0 : (pt > PtMax ? PtMax : pt), eta, phi, pid);
  endfunction

  // Charged hadrons drawn hadron_weight times in hadron_weight + 7, the other kinds as listed
  function automatic bpf_pid_e random_pid(input int hadron_weight);
    bpf_pid_e others[7] = '{
        PID_ELECTRON,
        PID_MUON,
        PID_NEUTRAL,
        PID_NEUTRAL,
        PID_PHOTON,
        PID_PHOTON,
        PID_PHOTON
    };
    int draw = $urandom_range(hadron_weight + 6);
    return draw < hadron_weight ? PID_HADRON : others[draw-hadron_weight];
  endfunction

  // Candidates. A charged candidate is displaced at displaced_percent, and at 0 no draw is made,
  // so the random stream of a testbench without displaced candidates is unchanged.
  function automatic bpf_cand_t make_cand(input point_t p, input int hadron_weight,
                                          input int displaced_percent = 0);
    bpf_cand_t cand;
    bpf_pid_e  pid;
    pid  = p.pid != 0 ? bpf_pid_e'(p.pid) : random_pid(hadron_weight);
    cand = cand_word(bpf_pt_t'(p.pt), bpf_eta_t'(p.eta), bpf_phi_t'(p.phi), pid, 1'b0);
    if (pid == PID_NEUTRAL || pid == PID_PHOTON) begin
      cand.weight = WEIGHT_W'($urandom_range(WEIGHT_ONE));
    end else begin
      cand.z0     = bpf_z0_t'($urandom());
      cand.weight = WEIGHT_W'(WEIGHT_ONE);
      cand.charge = 1'($urandom());
      if (displaced_percent != 0) cand.displaced = $urandom_range(99) < displaced_percent;
    end
    return cand;
  endfunction

  // Only valid, pT and phi are taken from the point, for a unit that must ignore the rest
  function automatic bpf_cand_t loose_cand(input point_t p);
    bpf_cand_t cand;
    cand        = '0;
    cand.valid  = 1'b1;
    cand.pt     = bpf_pt_t'(p.pt);
    cand.eta    = bpf_eta_t'($urandom());
    cand.phi    = bpf_phi_t'(p.phi);
    cand.pid    = bpf_pid_e'($urandom_range(5, 1));
    cand.z0     = bpf_z0_t'($urandom());
    cand.weight = WEIGHT_W'($urandom());
    cand.charge = 1'($urandom());
    return cand;
  endfunction

  // Ranks
  function automatic void sort_by_pt(inout point_t points[$]);
    for (int i = 1; i < points.size(); i++) begin
      point_t moving = points[i];
      int j = i - 1;
      while (j >= 0 && points[j].pt < moving.pt) begin
        points[j+1] = points[j];
        j--;
      end
      points[j+1] = moving;
    end
  endfunction

  // Descending pT, earlier points first on a tie, then spread over random ranks unless
  // null_percent is 0
  function automatic void place_spread(input point_t points[$], input int null_percent,
                                       input int hadron_weight, output bpf_cand_t ranks[Ranks],
                                       input int displaced_percent = 0);
    int     slots [$];
    int     chosen[$];
    point_t sorted[$];
    sorted = points;
    sort_by_pt(sorted);
    while (sorted.size() > Ranks) void'(sorted.pop_back());
    foreach (ranks[r]) ranks[r] = '0;
    if (null_percent == 0) begin
      foreach (sorted[i]) ranks[i] = make_cand(sorted[i], hadron_weight, displaced_percent);
      return;
    end
    for (int r = 0; r < Ranks; r++) slots.push_back(r);
    slots.shuffle();
    for (int i = 0; i < sorted.size(); i++) chosen.push_back(slots[i]);
    chosen.sort();
    foreach (sorted[i]) ranks[chosen[i]] = make_cand(sorted[i], hadron_weight, displaced_percent);
  endfunction

  // Descending pT as the global sorter sends them, each rank null at null_percent
  function automatic void place_thinned(input point_t points[$], input int null_percent,
                                        input int hadron_weight, output bpf_cand_t ranks[Ranks],
                                        input int displaced_percent = 0);
    point_t sorted[$];
    int     next;
    sorted = points;
    sort_by_pt(sorted);
    next = 0;
    for (int r = 0; r < Ranks; r++) begin
      ranks[r] = '0;
      if (next < sorted.size() && $urandom_range(99) >= null_percent) begin
        ranks[r] = make_cand(sorted[next], hadron_weight, displaced_percent);
        next++;
      end
    end
  endfunction

  // Any order on random ranks, with junk behind valid 0 on the other ranks in some events
  function automatic void scatter(input point_t points[$], output bpf_cand_t ranks[Ranks]);
    int slots[$];
    bit junk;
    junk = $urandom_range(1) != 0;
    foreach (ranks[r]) begin
      ranks[r] = '0;
      if (junk) begin
        ranks[r] = bpf_cand_t'({$urandom(), $urandom()});
        ranks[r].valid = 1'b0;
      end
    end
    for (int r = 0; r < Ranks; r++) slots.push_back(r);
    slots.shuffle();
    foreach (points[i]) ranks[slots[i]] = loose_cand(points[i]);
  endfunction

  // Cluster centres
  function automatic void random_centres(input int count, input int eta_reach, output int eta[$],
                                         output int phi[$]);
    eta = {};
    phi = {};
    for (int c = 0; c < count; c++) begin
      eta.push_back($urandom_range(2 * eta_reach) - eta_reach);
      phi.push_back($urandom_range(PHI_PERIOD - 1) + PHI_MIN);
    end
  endfunction

endpackage
