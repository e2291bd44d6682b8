// Replay files for the gate-level check, written only with +gate_dump=<folder>

// Both files are sampled 2 ps after a rising edge, once the testbench has driven its inputs and
// the model has taken the clock. A core edge can fall inside those 2 ps after an APB edge, so the
// core clock count of an APB line is taken on the APB edge itself, which never meets a core edge
// (odd and even picoseconds).
int dump_core = 0;
int dump_apb = 0;
longint dump_apb_edge = 0;
longint dump_apb_cycle = 0;
bit dump_access = 0;
bit dump_read = 0;
int unsigned dump_addr = 0;
int unsigned dump_first = 0;
int dump_first_error = 0;

initial begin
  string folder;
  if ($value$plusargs("gate_dump=%s", folder)) begin
    dump_core = $fopen({folder, "/core.txt"}, "w");
    dump_apb  = $fopen({folder, "/apb.txt"}, "w");
    if (dump_core == 0 || dump_apb == 0) $fatal(1, "cannot write the replay files in %s", folder);
    $fdisplay(dump_core,
              "# clock rst_n bc0 ocr up valid ctrl data check out_valid out_ctrl out_data");
    $fdisplay(dump_core,
              "# check, out_valid, out_ctrl and out_data hold links 2 (objects), 1 and 0 in turn");
    $fdisplay(
        dump_apb,
        "# edge core_clock presetn psel penable pwrite addr wdata read first last mask errors");
  end
end

// Per output link, bit 0 checks valid, bit 1 ctrl and bit 2 data, with the rules of the idle and
// timing check above. The model output is stale during a core reset, where valid is expected low.
localparam int DUMP_LINKS = $bits(out_valid);

function automatic int dump_checks(longint now, int valid);
  if (model_base < 0) return now > 0 ? 1 : 0;
  if (valid != 0) return 7;
  return now - model_base >= 2 ? 5 : 1;
endfunction

always @(posedge clk) begin
  if (dump_core != 0) begin
    #2ps;
    begin
      longint now;
      int valid;
      int ctrl;
      longint unsigned data;
      int checks;
      string valid_bits;
      string ctrl_bits;
      string words;
      now = cycle - 1;
      checks = 0;
      valid_bits = "";
      ctrl_bits = "";
      words = "";

      // Highest link first, as in a packed vector
      for (int l = DUMP_LINKS - 1; l >= 0; l--) begin
        bpf_model_output(l, valid, ctrl, data);
        if (model_base < 0) valid = 0;
        checks |= dump_checks(now, valid) << (3 * l);
        valid_bits = {valid_bits, valid != 0 ? "1" : "0"};
        ctrl_bits = {ctrl_bits, ctrl != 0 ? "1" : "0"};
        words = {words, $sformatf("%016h", data)};
      end
      $fdisplay(dump_core, "%0d %b %b %b %h %h %h %h %03h %s %s %s", now, rst_ni, bc0, ocr,
                link_up, link_valid, link_ctrl, link_data, checks, valid_bits, ctrl_bits, words);
    end
  end
end

// A transfer completes on the edge after which its access phase is gone. Read data is expected
// between the model values at the setup and the completion edge, as in the checked reads.
always @(posedge pclk) begin
  if (dump_apb != 0) begin
    dump_apb_cycle = cycle;
    #2ps;
    begin
      bit access;
      int kind;
      int unsigned last;
      int unsigned mask;
      int last_error;
      access = psel && penable;
      kind = 0;
      last = 0;
      mask = '1;
      last_error = 0;
      if (psel && !penable) begin
        dump_read  = !pwrite;
        dump_addr  = paddr;
        dump_first = bpf_model_apb_read(paddr, dump_first_error);
      end else if (dump_access && !access) begin
        kind = 3;
        if (dump_read) begin
          last = bpf_model_apb_read(dump_addr, last_error);
          if (dump_addr == REG_STATUS) mask = ~32'd1;
          kind = counter_addr(dump_addr) ? 2 : 1;
        end
      end
      $fdisplay(dump_apb, "%0d %0d %b %b %b %b %03h %08h %0d %08h %08h %08h %0d%0d", dump_apb_edge,
                dump_apb_cycle, presetn, psel, penable, pwrite, paddr, pwdata, kind,
                kind == 1 || kind == 2 ? dump_first : 0, last, mask,
                kind == 1 || kind == 2 ? dump_first_error : 0, last_error);
      dump_access = access;
      dump_apb_edge++;
    end
  end
end

final begin
  if (dump_core != 0) $fclose(dump_core);
  if (dump_apb != 0) $fclose(dump_apb);
end
