// Top-level testbench types, generator imports, link PHY and scoreboard
package bpf_tb_pkg;

  import bpf_model_dpi_pkg::*;

  // Generator
  import "DPI-C" function void bpf_gen_init(
    input int large_build,
    input int seed
  );
  import "DPI-C" function void bpf_gen_set(
    input string name,
    input int value
  );
  import "DPI-C" function int bpf_gen_event(
    input int mode,
    output longint unsigned payload[992]
  );
  import "DPI-C" function int bpf_gen_info(input string name);
  import "DPI-C" function int unsigned bpf_gen_crc32(
    input longint unsigned words[66],
    input int count
  );
  import "DPI-C" function int bpf_gen_core_region(
    input int eta,
    input int phi
  );
  import "DPI-C" function int bpf_gen_in_extended(
    input int region,
    input int eta,
    input int phi
  );

  typedef enum int {
    GEN_PHYSICS      = 0,
    GEN_EMPTY        = 1,
    GEN_NO_TRACKS    = 2,
    GEN_EDGES        = 3,
    GEN_FULL_REGION  = 4,
    GEN_LAST_TRACK   = 5,
    GEN_LAST_NEUTRAL = 6,
    GEN_ALPHA        = 7,
    GEN_TIES         = 8,
    GEN_FULL_LOAD    = 9,
    GEN_FULL_STORES  = 10,
    GEN_RANK_EDGE    = 11,
    GEN_BUSY_REGIONS = 12
  } gen_mode_e;

  // Frame faults injected by the PHY
  typedef enum int {
    INJ_NONE,
    INJ_CRC_PAYLOAD,
    INJ_CRC_TRAILER,
    INJ_CROSSING,
    INJ_ORBIT,
    INJ_LINK_ID,
    INJ_DROP,
    INJ_LATE9,
    INJ_LATE8_BUBBLE,
    INJ_SHORT,
    INJ_BAD_CTRL,
    INJ_EXTRA_HEADER,
    INJ_TIMEOUT
  } injection_e;

  // Constants of the interface
  localparam int ROWS = 62;
  localparam int FRAME_WORDS = 64;
  localparam int OUT_WORDS = 66;
  localparam int SLOT_CLOCKS = 66;
  localparam int DESKEW = 72;
  localparam int LATENCY = 400;
  localparam int ORBIT_CLOCKS = 39204;
  localparam int SLOTS_PER_ORBIT = 594;
  localparam int CROSSINGS = 3564;
  localparam int HEADER_WINDOW = 8;
  localparam logic [15:0] SYNC_HEADER = 16'hBC5A;
  localparam logic [15:0] SYNC_TRAILER = 16'hE7A5;

  // Registers
  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_BUILD = 'h004;
  localparam int unsigned REG_CTRL = 'h008;
  localparam int unsigned REG_STATUS = 'h00C;
  localparam int unsigned REG_LINK_MASK = 'h010;
  localparam int unsigned REG_TIMING = 'h014;
  localparam int unsigned REG_LINK_QUAL = 'h018;
  localparam int unsigned REG_VTX_CUT = 'h01C;
  localparam int unsigned REG_VTX_SAT = 'h020;
  localparam int unsigned REG_LINK_LIMIT = 'h024;
  localparam int unsigned REG_PU_ZCUT = 'h028;
  localparam int unsigned REG_NEUTRAL_PT_MIN = 'h02C;
  localparam int unsigned REG_DISP_D0 = 'h030;
  localparam int unsigned REG_DISP_ZCUT = 'h034;
  localparam int unsigned REG_PU_MEDIAN = 'h040;
  localparam int unsigned REG_PU_INVRMS = 'h060;
  localparam int unsigned REG_RES_THR = 'h100;
  localparam int unsigned REG_CORE_STATUS = 'h400;
  localparam int unsigned REG_LINK_STATE = 'h404;
  localparam int unsigned REG_LINK_COUNT = 'h500;
  localparam int unsigned REG_REGION_COUNT = 'h600;
  localparam int unsigned REG_SKIPPED = 'h740;
  localparam int unsigned REG_RESYNCS = 'h744;
  localparam int unsigned REG_BC0_ERRORS = 'h748;
  localparam int unsigned REG_EVENTS = 'h74C;
  localparam int unsigned REG_JET_OVERFLOW = 'h750;
  localparam int unsigned REG_JET_SEED_PT = 'h080;
  localparam int unsigned REG_JET_PT_MIN = 'h084;
  localparam int unsigned REG_TAU_SIGNAL_DR2 = 'h088;
  localparam int unsigned REG_TAU_PT_MIN = 'h08C;
  localparam int unsigned REG_TAU_PI0_PT = 'h090;
  localparam int unsigned REG_TAU_ISO = 'h094;
  localparam int unsigned REG_TAU_OVERFLOW = 'h754;

  localparam int unsigned CTRL_COMMIT = 1;
  localparam int unsigned CTRL_RESYNC = 2;
  localparam int unsigned CTRL_CLEAR = 4;

  // Error word fields
  localparam int ERR_CRC = 0;
  localparam int ERR_ID = 16;
  localparam int ERR_MISSING = 32;
  localparam int ERR_OVERFLOW = 48;
  localparam int ERR_ECC = 57;
  localparam int ERR_RESYNC = 58;
  localparam int ERR_SKIPPED = 59;
  localparam int ERR_BC0 = 60;

  typedef logic [63:0] word_t;
  typedef word_t frame_t[66];

  // Configuration as programmed over APB, starting from the register reset values
  class tb_config;
    int unsigned link_mask = 0;
    int unsigned frame_offset = 0;
    int unsigned bx_offset = 0;
    int unsigned qual_count = 4;
    int unsigned err_limit = 4;
    int unsigned qual_min = 1;
    int unsigned pt_min = 8;
    int unsigned vtx_sat = 400;
    int unsigned limit_had = 'h1E;
    int unsigned limit_em = 'h14;
    int unsigned limit_mu = 'h14;
    int unsigned zcut = 20;
    int unsigned neutral_pt_min = 4;
    int unsigned disp_d0 = 1023;
    int unsigned disp_zcut = 200;
    int unsigned jet_seed_pt = 8;
    int unsigned jet_pt_min = 60;
    int unsigned tau_signal_dr2 = 525;
    int unsigned tau_pt_min = 80;
    int unsigned tau_pi0_pt = 10;
    int unsigned tau_iso = 64;
    int unsigned median[8];
    int unsigned invrms[8];
    int unsigned res_thr[64];

    function new();
      foreach (median[i]) median[i] = 'h040000;
      foreach (invrms[i]) invrms[i] = 'h2000;
      foreach (res_thr[i]) res_thr[i] = 16;
    endfunction

    function tb_config clone();
      tb_config copy;
      copy = new();
      copy.link_mask = link_mask;
      copy.frame_offset = frame_offset;
      copy.bx_offset = bx_offset;
      copy.qual_count = qual_count;
      copy.err_limit = err_limit;
      copy.qual_min = qual_min;
      copy.pt_min = pt_min;
      copy.vtx_sat = vtx_sat;
      copy.limit_had = limit_had;
      copy.limit_em = limit_em;
      copy.limit_mu = limit_mu;
      copy.zcut = zcut;
      copy.neutral_pt_min = neutral_pt_min;
      copy.disp_d0 = disp_d0;
      copy.disp_zcut = disp_zcut;
      copy.jet_seed_pt = jet_seed_pt;
      copy.jet_pt_min = jet_pt_min;
      copy.tau_signal_dr2 = tau_signal_dr2;
      copy.tau_pt_min = tau_pt_min;
      copy.tau_pi0_pt = tau_pi0_pt;
      copy.tau_iso = tau_iso;
      copy.median = median;
      copy.invrms = invrms;
      copy.res_thr = res_thr;
      return copy;
    endfunction

    // Shadow registers in the order they are written, with their values
    function void registers(output int unsigned addrs[$], output int unsigned values[$]);
      addrs = '{
          REG_TIMING,
          REG_LINK_QUAL,
          REG_VTX_CUT,
          REG_VTX_SAT,
          REG_LINK_LIMIT,
          REG_PU_ZCUT,
          REG_NEUTRAL_PT_MIN,
          REG_DISP_D0,
          REG_DISP_ZCUT,
          REG_LINK_MASK
      };
      values = '{
          frame_offset | bx_offset << 16,
          qual_count | err_limit << 8,
          qual_min | pt_min << 16,
          vtx_sat,
          limit_had | limit_em << 8 | limit_mu << 16,
          zcut,
          neutral_pt_min,
          disp_d0,
          disp_zcut,
          link_mask
      };
      for (int i = 0; i < 8; i++) begin
        addrs.push_back(REG_PU_MEDIAN + 4 * i);
        values.push_back(median[i]);
        addrs.push_back(REG_PU_INVRMS + 4 * i);
        values.push_back(invrms[i]);
      end
      for (int i = 0; i < 64; i++) begin
        addrs.push_back(REG_RES_THR + 4 * i);
        values.push_back(res_thr[i]);
      end

      // Jet and tau thresholds
      addrs.push_back(REG_JET_SEED_PT);
      values.push_back(jet_seed_pt);
      addrs.push_back(REG_JET_PT_MIN);
      values.push_back(jet_pt_min);
      addrs.push_back(REG_TAU_SIGNAL_DR2);
      values.push_back(tau_signal_dr2);
      addrs.push_back(REG_TAU_PT_MIN);
      values.push_back(tau_pt_min);
      addrs.push_back(REG_TAU_PI0_PT);
      values.push_back(tau_pi0_pt);
      addrs.push_back(REG_TAU_ISO);
      values.push_back(tau_iso);
    endfunction
  endclass

  // Frame offset and crossing offset as the timebase uses them
  function automatic int effective_offset(int unsigned frame_offset);
    return frame_offset > 65 ? 65 : int'(frame_offset);
  endfunction

  function automatic int effective_bx(int unsigned bx_offset);
    return int'(bx_offset % CROSSINGS);
  endfunction

  function automatic word_t header_word(int crossing, int orbit, int link);
    return {SYNC_HEADER, 12'(crossing), 24'(orbit), 4'(link), 8'h00};
  endfunction

  function automatic word_t trailer_word(int unsigned crc);
    return {SYNC_TRAILER, 16'h0000, crc};
  endfunction

  function automatic int unsigned frame_crc(const ref frame_t words, input int count);
    longint unsigned flat[66];
    foreach (flat[i]) flat[i] = i < count ? words[i] : 0;
    return bpf_gen_crc32(flat, count);
  endfunction

  // Decoded fields for messages
  function automatic string describe_candidate(word_t word);
    // Signed fields go through typed locals, because Verilator printed a $signed part-select
    // of the 64-bit word as a 32-bit value with the wrong sign extension
    logic signed [10:0] eta;
    logic signed [10:0] phi;
    logic signed [ 9:0] z0;
    if (word == 0) return "null";
    eta = word[46:36];
    phi = word[35:25];
    z0  = word[21:12];
    return $sformatf(
        "pt %0d eta %0d phi %0d id %0d z0 %0d w %0d q %0d d %0d",
        word[62:47],
        eta,
        phi,
        word[24:22],
        z0,
        word[11:3],
        word[2],
        word[1]
    );
  endfunction

  function automatic string describe_trailer(word_t word);
    return $sformatf(
        "crc %08h epoch %0d late %0d slot %0d crossing %0d orbit %0d",
        word[63:32],
        word[31],
        word[30],
        word[29:20],
        word[19:8],
        word[7:0]
    );
  endfunction

  // One link PHY: frames are queued as timed words and played out one word per clock
  class link_phy;
    int link;
    int skew;
    int bubble_max;
    bit idle_noise;
    longint next_free;
    longint beat_time[$];
    word_t beat_data[$];
    bit beat_ctrl[$];
    int offset_seen[16];
    int full_budget_frames;

    // Clock of each payload word of the last frame sent, up to a control word that breaks it,
    // and the frame's nominal start (-1 when the last call sent nothing)
    longint frame_nominal;
    longint row_time[ROWS];
    int rows_sent;

    function new(int link);
      this.link = link;
      skew = 0;
      bubble_max = 0;
      idle_noise = 0;
      next_free = 0;
      frame_nominal = -1;
      rows_sent = 0;
    endfunction

    // Queues a frame for nominal slot start `nominal`. Returns 1 when the frame was sent; the
    // first and last clocks and the bubble count come back for the caller's bookkeeping.
    function automatic bit send(longint nominal, const ref frame_t words, input bit ctrl[66],
                                input int count, injection_e injection, output longint first,
                                output longint last);
      longint start;
      int bubbles;
      int budget;
      int slots_after_header;
      bit bubble_before[66];
      longint t;
      bit rows_open;

      frame_nominal = -1;
      rows_sent = 0;
      case (injection)
        INJ_LATE9: start = nominal + 9;
        INJ_LATE8_BUBBLE: start = nominal + 8;
        default: start = nominal + skew;
      endcase
      if (start < next_free) start = next_free;
      if (start > nominal + HEADER_WINDOW && injection != INJ_LATE9) begin
        // The link slipped past the header window, so this frame is lost. The next one starts
        // at its own skew, but never on top of a frame still in flight, which can reach into
        // the next slot when the source restarts its orbits.
        first = -1;
        last  = -1;
        return 0;
      end

      budget = int'(nominal + HEADER_WINDOW - start);
      if (budget < 0) budget = 0;
      if (budget > bubble_max) budget = bubble_max;
      // A timeout frame has one bubble more than the header window allows, so that its trailer
      // lands exactly on the deadline W(k)
      if (injection == INJ_TIMEOUT) bubbles = int'(nominal + HEADER_WINDOW - start) + 1;
      else bubbles = injection == INJ_LATE8_BUBBLE ? 1 : $urandom_range(budget, 0);
      if (bubbles == budget && budget == int'(nominal + HEADER_WINDOW - start)) begin
        full_budget_frames++;
      end
      if (start - nominal < 16) offset_seen[start-nominal]++;

      slots_after_header = count - 1;
      foreach (bubble_before[i]) bubble_before[i] = 0;
      for (int b = 0; b < bubbles; b++) begin
        int position;
        position = 1 + int'($urandom_range(slots_after_header - 1, 0));
        if (bubble_before[position]) b--;
        else bubble_before[position] = 1;
      end

      t = start;
      rows_open = 1;
      for (int i = 0; i < count; i++) begin
        if (bubble_before[i]) t++;
        beat_time.push_back(t);
        beat_data.push_back(words[i]);
        beat_ctrl.push_back(ctrl[i]);
        if (i > 0 && ctrl[i]) rows_open = 0;
        else if (i > 0 && rows_open && rows_sent < ROWS) row_time[rows_sent++] = t;
        t++;
      end
      frame_nominal = nominal;
      first = start;
      last = t - 1;
      next_free = t + ((bubbles >= 2) ? 0 : 2 - bubbles);
      return 1;
    endfunction

    function automatic void tick(longint now, output bit valid, output bit ctrl,
                                 output word_t data);
      while (beat_time.size() > 0 && beat_time[0] < now) begin
        void'(beat_time.pop_front());
        void'(beat_data.pop_front());
        void'(beat_ctrl.pop_front());
      end
      if (beat_time.size() > 0 && beat_time[0] == now) begin
        valid = 1;
        ctrl  = beat_ctrl.pop_front();
        data  = beat_data.pop_front();
        void'(beat_time.pop_front());
      end else begin
        valid = 0;
        ctrl  = idle_noise ? 1'($urandom) : 1'b0;
        data  = idle_noise ? {$urandom, $urandom} : '0;
      end
    endfunction

    function automatic void flush();
      beat_time.delete();
      beat_data.delete();
      beat_ctrl.delete();
      next_free = 0;
    endfunction
  endclass

  // Expected event from the model
  class expected_event;
    longint word0;
    longint start;
    longint deadline;
    int slot;
    int crossing;
    int orbit;
    int epoch;
    word_t words[2][66];
  endclass

  // Event as seen at the output ports, after matching
  class seen_event;
    longint word0;
    longint start;
    longint deadline;
    int slot;
    int epoch;
    int latency;
    bit matched;
    int bad_words;
    word_t words[2][66];

    function word_t error_word();
      return words[1][0];
    endfunction

    function int candidates();
      int n;
      n = 0;
      for (int l = 0; l < 2; l++) for (int w = 1; w <= 64; w++) n += int'(words[l][w][63]);
      return n;
    endfunction
  endclass

  class scoreboard;
    string test_name;
    int seed;
    expected_event expected[$];
    seen_event seen[$];
    int errors;
    int mismatched_events;
    int compared;
    int latency_count[int];
    int last_epoch;
    int epoch_changes;

    function new(string test_name, int seed);
      this.test_name = test_name;
      this.seed = seed;
      errors = 0;
      mismatched_events = 0;
      compared = 0;
      last_epoch = -1;
      epoch_changes = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 60) $display("FAIL %s seed %0d: %s", test_name, seed, text);
      else if (errors == 61) $display("FAIL %s: further failures not printed", test_name);
    endfunction

    function void add(expected_event event_record);
      expected.push_back(event_record);
    endfunction

    // An event has left on both links with word 0 on clock `word0`
    function void dut_event(longint word0, const ref word_t words[2][66]);
      expected_event want;
      seen_event got;
      int bad_words;

      // Events that should have started before this one and never did
      while (expected.size() > 0 && expected[0].word0 + SLOT_CLOCKS / 2 < word0) begin
        want = expected.pop_front();
        fail($sformatf(
             "slot %0d crossing %0d orbit %0d: no output event, expected word 0 at %0d",
             want.slot,
             want.crossing,
             want.orbit,
             want.word0
             ));
      end
      got = new();
      got.word0 = word0;
      got.words = words;
      if (expected.size() == 0 || expected[0].word0 - SLOT_CLOCKS / 2 > word0) begin
        fail($sformatf(
             "unexpected output event at clock %0d: trailer %s",
             word0,
             describe_trailer(
                 words[0][65]
             )
             ));
        got.matched = 0;
        got.slot = -1;
        seen.push_back(got);
        return;
      end

      want = expected.pop_front();
      got.matched = 1;
      got.start = want.start;
      got.deadline = want.deadline;
      got.slot = want.slot;
      got.epoch = want.epoch;
      got.latency = int'(word0 - (want.deadline - 1));
      latency_count[got.latency]++;
      compared++;

      if (word0 != want.word0) begin
        fail($sformatf(
             "slot %0d crossing %0d: word 0 at clock %0d, expected %0d (W-1+%0d)",
             want.slot,
             want.crossing,
             word0,
             want.word0,
             LATENCY
             ));
      end

      // Tag in the trailers
      for (int l = 0; l < 2; l++) begin
        word_t trailer;
        trailer = words[l][65];
        if (int'(trailer[29:20]) != want.slot || int'(trailer[19:8]) != want.crossing ||
            int'(trailer[7:0]) != (want.orbit & 255) || int'(trailer[31]) != want.epoch) begin
          fail($sformatf(
               "slot %0d crossing %0d orbit %0d epoch %0d: link %0d trailer carries %s",
               want.slot,
               want.crossing,
               want.orbit,
               want.epoch,
               l,
               describe_trailer(
                   trailer
               )
               ));
        end
      end

      // Output CRC, computed here
      for (int l = 0; l < 2; l++) begin
        frame_t flat;
        int unsigned crc;
        foreach (flat[i]) flat[i] = words[l][i];
        crc = frame_crc(flat, 65);
        if (words[l][65][63:32] != crc) begin
          fail($sformatf(
               "slot %0d: link %0d trailer CRC %08h, words 0 to 64 give %08h",
               want.slot,
               l,
               words[l][65][63:32],
               crc
               ));
        end
      end

      // Every word against the model
      bad_words = 0;
      for (int l = 0; l < 2; l++) begin
        for (int w = 0; w < OUT_WORDS; w++) begin
          if (words[l][w] !== want.words[l][w]) begin
            bad_words++;
            if (bad_words <= 6 && mismatched_events < 12) begin
              fail($sformatf(
                   "slot %0d crossing %0d orbit %0d link %0d word %0d: expected %016h (%s) seen %016h (%s)",
                   want.slot,
                   want.crossing,
                   want.orbit,
                   l,
                   w,
                   want.words[l][w],
                   word_name(
                       l, w, want.words[l][w]
                   ),
                   words[l][w],
                   word_name(
                       l, w, words[l][w]
                   )
                   ));
            end else begin
              errors++;
            end
          end
        end
      end
      got.bad_words = bad_words;
      if (bad_words > 0) begin
        mismatched_events++;
        if (mismatched_events <= 12) begin
          $display("FAIL %s seed %0d: slot %0d: %0d of 132 words differ", test_name, seed,
                   want.slot, bad_words);
        end
      end

      // Epoch bit
      if (last_epoch >= 0 && want.epoch != last_epoch) epoch_changes++;
      last_epoch = want.epoch;
      seen.push_back(got);
    endfunction

    static function string word_name(int link, int word, word_t value);
      if (word == 65) return describe_trailer(value);
      if (word == 0) begin
        if (link == 0) begin
          return $sformatf(
              "vertex valid %0d z %0d frac %0d sum %0d",
              value[63],
              $signed(
                  value[62:53]
              ),
              value[52],
              value[27:0]
          );
        end
        return $sformatf("error %016h", value);
      end
      return $sformatf("rank %0d %s", 2 * (word - 1) + link, describe_candidate(value));
    endfunction

    // Expected events whose last word should be out by `now`
    function void check_overdue(longint now);
      while (expected.size() > 0 && expected[0].word0 + OUT_WORDS + SLOT_CLOCKS / 2 < now) begin
        expected_event want;
        want = expected.pop_front();
        fail($sformatf(
             "slot %0d crossing %0d orbit %0d: no output event by clock %0d",
             want.slot,
             want.crossing,
             want.orbit,
             now
             ));
        $fatal(1, "expected event overdue");
      end
    endfunction

    // Core reset: events in flight are lost
    function void flush();
      expected.delete();
    endfunction

    function int single_latency();
      int value;
      value = -1;
      foreach (latency_count[l]) begin
        if (value >= 0) return -2;
        value = l;
      end
      return value;
    endfunction
  endclass

endpackage
