// Sequential model of the track and calorimeter linking rules and the candidates of a region

typedef struct {
  bpf_linked_t linked;
  int          neutral_pt[CAP_HAD];
  int          charged_sum[CAP_HAD];
} link_result_t;

// Not inlined at each call, unlike module functions in Verilator
class link_model;

  static function int wrap_once(int value);
    if (value > PHI_MAX) return value - PHI_PERIOD;
    if (value < PHI_MIN) return value + PHI_PERIOD;
    return value;
  endfunction

  static function int wrap_difference(int value);
    while (value > PHI_MAX) value -= PHI_PERIOD;
    while (value < PHI_MIN) value += PHI_PERIOD;
    return value;
  endfunction

  static function int distance2(int eta_a, int phi_a, int eta_b, int phi_b);
    int deta;
    int dphi;
    deta = eta_a - eta_b;
    dphi = wrap_difference(wrap_once(phi_a) - wrap_once(phi_b));
    return deta * deta + dphi * dphi;
  endfunction

  static function int clamp_limit(int field);
    return field > 30 ? 30 : field;
  endfunction

  static function int src_position(bpf_src_t src);
    return int'(src.row) * 16 + int'(src.link);
  endfunction

  // Store as a reduced-size link stage sees it, empty above the built slots of each kind
  static function bpf_region_store_t built_store(bpf_region_store_t store, int tracks,
                                                 int had_clusters, int em_clusters, int muons);
    bpf_region_store_t value;
    value = store;
    for (int s = tracks; s < CAP_TRACK; s++) value.trk[s] = '0;
    for (int s = had_clusters; s < CAP_HAD; s++) value.had[s] = '0;
    for (int s = em_clusters; s < CAP_EM; s++) value.em[s] = '0;
    for (int s = muons; s < CAP_MUON; s++) value.mu[s] = '0;
    return value;
  endfunction

  static function link_result_t run(bpf_region_store_t store, bpf_cfg_t cfg);
    link_result_t result;
    int limit_had;
    int limit_em;
    int limit_mu;
    int track_cluster[CAP_TRACK];
    int muon_track[CAP_MUON];
    int em_track[CAP_EM];
    int em_distance[CAP_EM];
    bit is_muon[CAP_TRACK];
    bit is_electron[CAP_TRACK];
    int kept_em[CAP_TRACK];

    result.linked = '0;
    foreach (result.neutral_pt[h]) begin
      result.neutral_pt[h]  = 0;
      result.charged_sum[h] = 0;
    end
    limit_had = clamp_limit(int'(cfg.limit_had));
    limit_em  = clamp_limit(int'(cfg.limit_em));
    limit_mu  = clamp_limit(int'(cfg.limit_mu));

    // Tracks to hadronic clusters
    foreach (track_cluster[t]) begin
      int best;
      int best_distance;
      best = -1;
      best_distance = 0;
      if (store.trk[t].valid) begin
        for (int h = 0; h < CAP_HAD; h++) begin
          int d;
          if (!store.had[h].valid) continue;
          d = distance2(store.trk[t].eta, store.trk[t].phi, store.had[h].eta, store.had[h].phi);
          if (d > limit_had * limit_had) continue;
          if (best < 0 || d < best_distance || (d == best_distance && src_position(
                  store.had[h].src
              ) < src_position(
                  store.had[best].src
              ))) begin
            best = h;
            best_distance = d;
          end
        end
      end
      track_cluster[t] = best;
    end

    // Muons and EM clusters to tracks
    foreach (muon_track[m]) begin
      int best;
      int best_distance;
      best = -1;
      best_distance = 0;
      if (store.mu[m].valid) begin
        for (int t = 0; t < CAP_TRACK; t++) begin
          int d;
          if (!store.trk[t].valid) continue;
          d = distance2(store.mu[m].eta, store.mu[m].phi, store.trk[t].eta, store.trk[t].phi);
          if (d > limit_mu * limit_mu) continue;
          if (best < 0 || d < best_distance || (d == best_distance && src_position(
                  store.trk[t].src
              ) < src_position(
                  store.trk[best].src
              ))) begin
            best = t;
            best_distance = d;
          end
        end
      end
      muon_track[m] = best;
    end

    foreach (em_track[g]) begin
      int best;
      int best_distance;
      best = -1;
      best_distance = 0;
      if (store.em[g].valid) begin
        for (int t = 0; t < CAP_TRACK; t++) begin
          int d;
          if (!store.trk[t].valid) continue;
          d = distance2(store.em[g].eta, store.em[g].phi, store.trk[t].eta, store.trk[t].phi);
          if (d > limit_em * limit_em) continue;
          if (best < 0 || d < best_distance || (d == best_distance && src_position(
                  store.trk[t].src
              ) < src_position(
                  store.trk[best].src
              ))) begin
            best = t;
            best_distance = d;
          end
        end
      end
      em_track[g] = best;
      em_distance[g] = best_distance;
    end

    // Identities
    foreach (is_muon[t]) begin
      is_muon[t] = 1'b0;
      is_electron[t] = 1'b0;
      kept_em[t] = -1;
    end
    foreach (muon_track[m]) begin
      if (muon_track[m] >= 0) is_muon[muon_track[m]] = 1'b1;
    end
    foreach (em_track[g]) begin
      if (em_track[g] >= 0 && !is_muon[em_track[g]]) is_electron[em_track[g]] = 1'b1;
    end

    // Each electron keeps its closest EM cluster
    for (int t = 0; t < CAP_TRACK; t++) begin
      if (!is_electron[t]) continue;
      for (int g = 0; g < CAP_EM; g++) begin
        if (em_track[g] != t) continue;
        if (kept_em[t] < 0 || em_distance[g] < em_distance[kept_em[t]] ||
            (em_distance[g] == em_distance[kept_em[t]] &&
             src_position(
                store.em[g].src
            ) < src_position(
                store.em[kept_em[t]].src
            ))) begin
          kept_em[t] = g;
        end
      end
    end

    // Charged candidates and neighbours
    for (int t = 0; t < CAP_TRACK; t++) begin
      if (!store.trk[t].valid) continue;
      result.linked.trk[t].valid = 1'b1;
      result.linked.trk[t].core = store.trk[t].core;
      result.linked.trk[t].pid = is_muon[t] ? PID_MUON : is_electron[t] ? PID_ELECTRON : PID_HADRON;
      result.linked.trk[t].pt = store.trk[t].pt;
      result.linked.trk[t].eta = store.trk[t].eta;
      result.linked.trk[t].phi = bpf_phi_t'(wrap_once(store.trk[t].phi));
      result.linked.trk[t].z0 = store.trk[t].z0;
      result.linked.trk[t].charge = store.trk[t].charge;
      result.linked.trk[t].displaced = store.trk[t].displaced;
    end

    // Photons
    for (int g = 0; g < CAP_EM; g++) begin
      bit absorbed;
      absorbed = em_track[g] >= 0 && kept_em[em_track[g]] == g;
      if (store.em[g].valid && store.em[g].core && !absorbed) begin
        result.linked.neu[CAP_HAD+g].valid = 1'b1;
        result.linked.neu[CAP_HAD+g].pid = PID_PHOTON;
        result.linked.neu[CAP_HAD+g].pt = store.em[g].et;
        result.linked.neu[CAP_HAD+g].eta = store.em[g].eta;
        result.linked.neu[CAP_HAD+g].phi = bpf_phi_t'(wrap_once(store.em[g].phi));
      end
    end

    // Residuals and neutral hadrons
    for (int h = 0; h < CAP_HAD; h++) begin
      int sum;
      int residual;
      int bin;
      sum = 0;
      for (int t = 0; t < CAP_TRACK; t++) begin
        if (store.trk[t].valid && !is_muon[t] && !is_electron[t] && track_cluster[t] == h) begin
          sum += int'(store.trk[t].pt);
        end
      end
      result.charged_sum[h] = sum;
      if (!store.had[h].valid) continue;
      residual = int'(store.had[h].et) - sum;
      bin = (sum >> 6) > 63 ? 63 : sum >> 6;
      if (residual > int'(cfg.res_thr[bin])) begin
        result.neutral_pt[h] = residual;
        if (store.had[h].core) begin
          result.linked.neu[h].valid = 1'b1;
          result.linked.neu[h].pid = PID_NEUTRAL;
          result.linked.neu[h].pt = bpf_pt_t'(residual);
          result.linked.neu[h].eta = store.had[h].eta;
          result.linked.neu[h].phi = bpf_phi_t'(wrap_once(store.had[h].phi));
        end
      end
      result.linked.had_share[h] = bpf_pt_t'(int'(store.had[h].et) - result.neutral_pt[h]);
    end

    return result;
  endfunction

endclass
