// Gate-level testbench of a bpf_top netlist in Icarus or Verilator

`timescale 1ps / 1ps

module bpf_gate_tb;

  parameter integer LINKS = 6;
  localparam integer OUT_LINKS = 3;
  localparam integer OBJECTS_LINK = 2;

  // Same clock phases as the top-level testbench, so that the replay sees the same crossings
  localparam integer CLK_HALF = 1134;
  localparam integer PCLK_HALF = 4885;
  localparam integer PCLK_START = 3300;

  // Reset check
  localparam integer CORE_RELEASE = 16;
  localparam integer APB_RELEASE = 8;
  localparam integer BC0_CLOCK = 100;
  localparam integer KNOWN_FROM = 4;

  localparam integer LINE_CHARS = 1024;

  // Ports
  reg                     clk = 1'b0;
  reg                     rst_ni;
  reg  [    LINKS*64-1:0] link_data;
  reg  [       LINKS-1:0] link_valid;
  reg  [       LINKS-1:0] link_ctrl;
  reg  [       LINKS-1:0] link_up;
  reg                     bc0;
  reg                     ocr;
  wire [OUT_LINKS*64-1:0] out_data;
  wire [   OUT_LINKS-1:0] out_valid;
  wire [   OUT_LINKS-1:0] out_ctrl;
  reg                     pclk = 1'b0;
  reg                     presetn;
  reg                     psel;
  reg                     penable;
  reg                     pwrite;
  reg  [            11:0] paddr;
  reg  [            31:0] pwdata;
  wire [            31:0] prdata;
  wire                    pready;
  wire                    pslverr;

  bpf_top u_dut (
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

  always #(CLK_HALF) clk = ~clk;

  initial begin
    #(PCLK_START);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  // Run state
  reg     [ 8*64-1:0] check_name;
  reg     [8*512-1:0] folder;
  integer             horizon;
  integer             errors = 0;
  integer             core_edges = 0;
  integer             apb_edges = 0;
  integer             words_checked = 0;
  integer             object_words_checked = 0;
  integer             reads_checked = 0;
  integer             writes_checked = 0;
  integer             limit = -1;
  reg                 finished = 1'b0;

  task automatic fail(input string text);
    begin
      errors = errors + 1;
      if (errors <= 40) $display("FAIL %0s", text);
      else if (errors == 41) $display("FAIL further failures not printed");
    end
  endtask

  // Control outputs must be 0 or 1 once the resets have reached them
  integer valid_clocks = 0;

  always @(negedge clk) begin
    if (!finished && core_edges >= KNOWN_FROM) begin
      if (^{out_valid, out_ctrl} === 1'bx) begin
        fail($sformatf("clock %0d: out_valid_o %b out_ctrl_o %b", core_edges, out_valid, out_ctrl));
      end
      if (out_valid === {OUT_LINKS{1'b1}}) valid_clocks = valid_clocks + 1;
    end
  end

  always @(negedge pclk) begin
    if (!finished && apb_edges >= KNOWN_FROM) begin
      if (^{pready, pslverr} === 1'bx) begin
        fail($sformatf("APB edge %0d: pready_o %b pslverr_o %b", apb_edges, pready, pslverr));
      end
    end
  end

  always @(posedge clk) core_edges <= core_edges + 1;

  // Progress lines, time-stamped by the run script to measure the speed
  integer progress = 0;

  always @(negedge clk) begin
    if (progress > 0 && core_edges % progress == 0) begin
      $display("progress: clock %0d", core_edges);
      $fflush;
    end
  end

  always @(posedge pclk) apb_edges <= apb_edges + 1;

  // Power-on as in the top-level testbench, the resets fall after time 0
  task automatic power_on(input up);
    begin
      rst_ni  = 1'b1;
      presetn = 1'b1;
      #200;
      rst_ni     = 1'b0;
      presetn    = 1'b0;
      psel       = 1'b0;
      penable    = 1'b0;
      pwrite     = 1'b0;
      paddr      = 12'h000;
      pwdata     = 32'h0;
      bc0        = 1'b0;
      ocr        = 1'b0;
      link_valid = {LINKS{1'b0}};
      link_ctrl  = {LINKS{1'b0}};
      link_data  = {LINKS * 64{1'b0}};
      link_up    = {LINKS{up}};
    end
  endtask

  // Check 1: reset from X with idle links and one bc0
  task automatic reset_check;
    begin
      power_on(1'b0);
      fork
        begin
          repeat (CORE_RELEASE) @(posedge clk);
          rst_ni <= 1'b1;
          while (core_edges < BC0_CLOCK) @(posedge clk);
          bc0 <= 1'b1;
          @(posedge clk);
          bc0 <= 1'b0;
        end
        begin
          repeat (APB_RELEASE) @(posedge pclk);
          presetn <= 1'b1;
        end
      join
      while (core_edges < horizon) @(posedge clk);
      @(negedge clk);
      finished = 1'b1;
      $display("reset check: control outputs checked from clock %0d to %0d, valid on %0d clocks",
               KNOWN_FROM, horizon, valid_clocks);
    end
  endtask

  // Check 2: replay of a top-level test. Each line of core.txt holds the inputs driven after one
  // core edge and the outputs the model expects at that edge, so the outputs of line k are
  // compared half a clock before edge k and its inputs go out on edge k. apb.txt does the same
  // for the APB edges.
  integer                    core_file;
  integer                    apb_file;
  reg     [8*LINE_CHARS-1:0] line;
  reg                        core_done = 1'b0;
  reg                        apb_done = 1'b0;

  // Core line fields
  integer                    core_clock;
  reg                        next_rst_n;
  reg                        next_bc0;
  reg                        next_ocr;
  reg     [       LINKS-1:0] next_up;
  reg     [       LINKS-1:0] next_valid;
  reg     [       LINKS-1:0] next_ctrl;
  reg     [    LINKS*64-1:0] next_data;
  reg     [ 3*OUT_LINKS-1:0] checks;
  reg     [   OUT_LINKS-1:0] want_valid;
  reg     [   OUT_LINKS-1:0] want_ctrl;
  reg     [OUT_LINKS*64-1:0] want_data;

  // APB line fields
  integer                    apb_edge;
  integer                    apb_core_clock;
  reg                        next_presetn;
  reg                        next_psel;
  reg                        next_penable;
  reg                        next_pwrite;
  reg     [            11:0] next_paddr;
  reg     [            31:0] next_pwdata;
  integer                    kind;
  reg     [            31:0] first;
  reg     [            31:0] last;
  reg     [            31:0] mask;
  reg     [             1:0] want_errors;
  reg                        in_access = 1'b0;

  // Next data line of a file, skipping comments; 0 at the end of the file
  function automatic integer next_line(input integer file);
    integer count;
    begin
      next_line = 0;
      line = 0;
      count = $fgets(line, file);
      while (count > 0 && line[8*(count-1)+:8] == "#") begin
        line  = 0;
        count = $fgets(line, file);
      end
      if (count > 0) next_line = 1;
    end
  endfunction

  task automatic read_core_line(output integer status);
    integer fields;
    begin
      status = 0;
      if (next_line(core_file)) begin
        fields = $sscanf(
            line,
            "%d %b %b %b %h %h %h %h %h %b %b %h",
            core_clock,
            next_rst_n,
            next_bc0,
            next_ocr,
            next_up,
            next_valid,
            next_ctrl,
            next_data,
            checks,
            want_valid,
            want_ctrl,
            want_data
        );
        if (fields != 12) begin
          fail($sformatf("core.txt: cannot parse line %0d (%0d fields)", core_edges, fields));
          status = -1;
        end else status = 1;
      end
    end
  endtask

  task automatic read_apb_line(output integer status);
    integer fields;
    begin
      status = 0;
      if (next_line(apb_file)) begin
        fields = $sscanf(
            line,
            "%d %d %b %b %b %b %h %h %d %h %h %h %b",
            apb_edge,
            apb_core_clock,
            next_presetn,
            next_psel,
            next_penable,
            next_pwrite,
            next_paddr,
            next_pwdata,
            kind,
            first,
            last,
            mask,
            want_errors
        );
        if (fields != 13) begin
          fail($sformatf("apb.txt: cannot parse line %0d (%0d fields)", apb_edges, fields));
          status = -1;
        end else status = 1;
      end
    end
  endtask

  task automatic apply_core;
    begin
      rst_ni     <= next_rst_n;
      bc0        <= next_bc0;
      ocr        <= next_ocr;
      link_up    <= next_up;
      link_valid <= next_valid;
      link_ctrl  <= next_ctrl;
      link_data  <= next_data;
    end
  endtask

  task automatic apply_apb;
    begin
      presetn <= next_presetn;
      psel    <= next_psel;
      penable <= next_penable;
      pwrite  <= next_pwrite;
      paddr   <= next_paddr;
      pwdata  <= next_pwdata;
    end
  endtask

  // Outputs of one core line against the model
  task automatic compare_core;
    integer l;
    reg [2:0] link_checks;
    reg [63:0] seen;
    reg [63:0] want;
    begin
      if (core_clock != core_edges) begin
        fail($sformatf("core.txt: line for clock %0d at clock %0d", core_clock, core_edges));
      end
      for (l = 0; l < OUT_LINKS; l = l + 1) begin
        link_checks = checks >> (3 * l);
        seen = out_data[64*l+:64];
        want = want_data[64*l+:64];
        if (link_checks[0] && out_valid[l] !== want_valid[l]) begin
          fail($sformatf(
               "clock %0d link %0d: out_valid_o %b, expected %b",
               core_edges,
               l,
               out_valid[l],
               want_valid[l]
               ));
        end
        if (link_checks[1] && out_ctrl[l] !== want_ctrl[l]) begin
          fail($sformatf(
               "clock %0d link %0d: out_ctrl_o %b, expected %b",
               core_edges,
               l,
               out_ctrl[l],
               want_ctrl[l]
               ));
        end
        if (link_checks[2] && seen !== want) begin
          fail($sformatf("clock %0d link %0d: out_data_o %h, expected %h", core_edges, l, seen, want
               ));
        end
        if (link_checks[2] && want_valid[l]) begin
          words_checked = words_checked + 1;
          if (l == OBJECTS_LINK) object_words_checked = object_words_checked + 1;
        end
      end
    end
  endtask

  // Handshake and read data of one APB line. The replayed access phases end where they ended in
  // the Verilator run, so PREADY must follow them or the replay no longer applies.
  task automatic compare_apb;
    reg access;
    reg error_ok;
    begin
      access = next_psel && next_penable;
      if (in_access && access && pready !== 1'b0) begin
        fail($sformatf("APB edge %0d: pready_o %b in a recorded wait state", apb_edges, pready));
      end
      if (in_access && !access) begin
        if (pready !== 1'b1) begin
          fail($sformatf("APB edge %0d: pready_o %b where the transfer completed", apb_edges, pready
               ));
        end
        error_ok = pslverr === want_errors[1] || pslverr === want_errors[0];
        case (kind)
          1, 2: begin
            reads_checked = reads_checked + 1;
            if (!error_ok) begin
              fail($sformatf(
                   "APB edge %0d: read %03h pslverr_o %b, expected %b",
                   apb_edges,
                   paddr,
                   pslverr,
                   want_errors[0]
                   ));
            end else if (kind == 2 && !pslverr) begin
              if (^prdata === 1'bx || prdata < (first < last ? first : last) ||
                  prdata > (first < last ? last : first)) begin
                fail($sformatf(
                     "APB edge %0d: read %03h prdata_o %h, expected %h to %h",
                     apb_edges,
                     paddr,
                     prdata,
                     first,
                     last
                     ));
              end
            end else if ((prdata & mask) !== (first & mask) && (prdata & mask) !== (last & mask)) begin
              fail(
                  $sformatf(
                  "APB edge %0d: read %03h prdata_o %h, expected %h", apb_edges, paddr, prdata, last
                  ));
            end
          end
          3: begin
            writes_checked = writes_checked + 1;
            if (pslverr !== 1'b0 && pslverr !== 1'b1) begin
              fail($sformatf("APB edge %0d: write %03h pslverr_o %b", apb_edges, paddr, pslverr));
            end
          end
          default: fail($sformatf("APB edge %0d: completion without a transfer kind", apb_edges));
        endcase
      end
      in_access = access;
    end
  endtask

  task automatic replay_check;
    integer status;
    integer apb_status;
    string  summary;
    begin
      core_file = $fopen({folder, "/core.txt"}, "r");
      apb_file  = $fopen({folder, "/apb.txt"}, "r");
      if (core_file == 0 || apb_file == 0) begin
        fail($sformatf("cannot open core.txt and apb.txt in %0s", folder));
        finished = 1'b1;
      end else begin
        power_on(1'b1);
        read_core_line(status);
        read_apb_line(apb_status);
        if (status != 1 || apb_status != 1) begin
          fail("replay files are empty or unreadable");
          finished = 1'b1;
        end
        fork
          while (!finished) begin
            @(posedge clk);
            apply_core;
            @(negedge clk);
            read_core_line(status);
            if (status != 1 || (limit >= 0 && core_edges >= limit)) begin
              core_done = status == 0;
              finished  = 1'b1;
            end else compare_core;
          end
          while (!finished) begin
            @(posedge pclk);
            if (!apb_done) begin
              if (apb_core_clock != core_edges) begin
                fail($sformatf(
                     "APB edge %0d: core clock %0d, recorded %0d",
                     apb_edge,
                     core_edges,
                     apb_core_clock
                     ));
              end
              apply_apb;
            end
            @(negedge pclk);
            if (!apb_done) begin
              read_apb_line(apb_status);
              if (apb_status == 1) compare_apb;
              else apb_done = 1'b1;
            end
          end
        join_any
        finished = 1'b1;
      end
      if (!core_done) begin
        fail($sformatf("replay stopped at clock %0d before the end of core.txt", core_edges));
      end else if (words_checked == 0) begin
        fail("replay compared no output word");
      end else if (object_words_checked == 0) begin
        fail("replay compared no word of the objects link");
      end
      summary = $sformatf(
          "replay: %0d clocks, %0d APB edges, %0d output words",
          core_edges,
          apb_edges,
          words_checked
      );
      $display("%0s (%0d on the objects link), %0d reads and %0d writes", summary,
               object_words_checked, reads_checked, writes_checked);
    end
  endtask

  initial begin
    if (!$value$plusargs("check=%s", check_name)) check_name = "reset";
    if (!$value$plusargs("horizon=%d", horizon)) horizon = 1024;
    if (!$value$plusargs("clocks=%d", limit)) limit = -1;
    if (!$value$plusargs("dump=%s", folder)) folder = "";
    if (!$value$plusargs("progress=%d", progress)) progress = 0;
    if (check_name == "reset") reset_check;
    else if (check_name == "replay") replay_check;
    else fail($sformatf("unknown check %0s", check_name));
    if (errors == 0) $display("PASS %0s", check_name);
    else $display("FAIL %0s: %0d failures", check_name, errors);
    $finish;
  end

endmodule
