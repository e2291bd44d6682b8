// Region slot allocator at a small capacity, with the copies of every event counted here

module bpf_region_slots_formal
  import bpf_pkg::*;
#(
    parameter int unsigned CAP      = 4,
    parameter int unsigned LANES    = 2,
    parameter int unsigned WIDTH    = 4,
    parameter int unsigned MAX_ROWS = 6
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] checks_o
);

  localparam int unsigned CountW = 6;

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic             bank;
    logic [LANES-1:0] core;
    logic [LANES-1:0] halo;
  } row_t;

  // Rows, each event opened by a first row in the other bank
  row_t   row;
  logic   event_open_q;
  count_t rows_q;
  logic   bank_q;

  assign row.valid = stim_i[0];
  assign row.first = stim_i[0] && (stim_i[1] || !event_open_q || rows_q == count_t'(MAX_ROWS));
  assign row.bank  = row.first ? !bank_q : bank_q;
  assign row.core  = stim_i[2+:LANES];
  assign row.halo  = stim_i[2+LANES+:LANES] & ~row.core;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_open_q <= 1'b0;
      rows_q       <= '0;
      bank_q       <= 1'b0;
    end else if (row.valid) begin
      event_open_q <= 1'b1;
      rows_q       <= row.first ? count_t'(1) : rows_q + 1'b1;
      bank_q       <= row.bank;
    end
  end

  logic [       LANES-1:0][WIDTH-3:0] entry;
  logic                               show;
  logic [         CAP-1:0][WIDTH-1:0] slot;
  logic [DROP_COUNT_W-1:0]            trunc;
  logic [DROP_COUNT_W-1:0]            drop;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry
    assign entry[lane] = stim_i[16+lane*(WIDTH-2)+:WIDTH-2];
  end

  bpf_region_slots #(
      .CAP  (CAP),
      .LANES(LANES),
      .WIDTH(WIDTH)
  ) u_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .row_valid_i(row.valid),
      .row_first_i(row.first),
      .bank_i     (row.bank),
      .core_i     (row.core),
      .halo_i     (row.halo),
      .entry_i    (entry),
      .show_i     (show),
      .slot_o     (slot),
      .trunc_o    (trunc),
      .drop_o     (drop)
  );

  // Copies that arrived, counted when the allocator writes their row
  row_t   [1:0] delay_q;
  count_t       core_in_q;
  count_t       halo_in_q;
  logic         seen_q;
  logic         seen_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q     <= '0;
      core_in_q   <= '0;
      halo_in_q   <= '0;
      seen_q      <= 1'b0;
      seen_bank_q <= 1'b0;
    end else begin
      delay_q <= {delay_q[0], row};
      seen_q  <= delay_q[1].valid;
      if (delay_q[1].valid) begin
        core_in_q   <= (delay_q[1].first ? '0 : core_in_q) + count_t'($countones(delay_q[1].core));
        halo_in_q   <= (delay_q[1].first ? '0 : halo_in_q) + count_t'($countones(delay_q[1].halo));
        seen_bank_q <= delay_q[1].bank;
      end
    end
  end

  // The bank just written is shown
  assign show = seen_bank_q;

  count_t kept_core;
  count_t kept_halo;
  logic   packed_slots;

  always_comb begin
    kept_core = '0;
    kept_halo = '0;
    for (int index = 0; index < CAP; index++) begin
      kept_core += count_t'(slot[index][WIDTH-1] && slot[index][WIDTH-2]);
      kept_halo += count_t'(slot[index][WIDTH-1] && !slot[index][WIDTH-2]);
    end
    packed_slots = 1'b1;
    for (int index = 0; index < CAP; index++) begin
      if (count_t'(index) < kept_core) begin
        packed_slots &= slot[index][WIDTH-1] && slot[index][WIDTH-2];
      end else if (count_t'(index) >= count_t'(CAP) - kept_halo) begin
        packed_slots &= slot[index][WIDTH-1] && !slot[index][WIDTH-2];
      end else begin
        packed_slots &= !slot[index][WIDTH-1];
      end
    end
  end

  logic cores_add_up;
  logic halos_add_up;
  logic halo_only_when_no_truncation;
  logic drop_only_when_full;

  assign cores_add_up = kept_core + count_t'(trunc) == core_in_q && trunc < DROP_COUNT_W'(64);
  assign halos_add_up = kept_halo + count_t'(drop) == halo_in_q && drop < DROP_COUNT_W'(64);
  assign halo_only_when_no_truncation = trunc == '0 || kept_halo == '0;
  assign drop_only_when_full = drop == '0 || kept_core + kept_halo == count_t'(CAP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_o <= '0;
    end else if (seen_q && (trunc != '0 || drop != '0)) begin
      checks_o <= checks_o + 1'b1;
    end
  end

  logic unused_stim;
  assign unused_stim = ^{stim_i[31:16+LANES*(WIDTH-2)], stim_i[15:2+2*LANES]};

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_ni);
  end

  CoresAddUp :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || cores_add_up);
  HalosAddUp :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || halos_add_up);
  CoreNotLostForHalo :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || halo_only_when_no_truncation);
  DropOnlyWhenFull :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || drop_only_when_full);
  SlotsPacked :
  assert property (@(posedge clk_i) !rst_ni || !seen_q || packed_slots);
`else
  CoresAddUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q |-> cores_add_up);
  HalosAddUp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q |-> halos_add_up);
  CoreNotLostForHalo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && trunc != '0 |-> kept_halo == '0);
  DropOnlyWhenFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && drop != '0 |-> kept_core + kept_halo == count_t'(CAP));
  SlotsPacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q |-> packed_slots);
`endif

endmodule
