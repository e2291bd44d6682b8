// Slot allocator and store banks of one region and one object kind.
// Prefix counts over the kind's lanes rank every core and halo copy of a row, and the running
// counts nc and nh turn the ranks into slots: core copies fill up from slot 0, halo copies fill
// down from the top, and a core copy that finds the store full takes the newest halo slot. We write
// into the bank of the event's parity, and the first row of an event also clears the valid bit of
// every slot it does not write, which costs no extra clock.

`include "bpf_assert.svh"

module bpf_region_slots
  import bpf_pkg::*;
#(
    parameter int unsigned CAP   = 32,
    parameter int unsigned LANES = 2,
    parameter int unsigned WIDTH = 64
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               row_valid_i,
    input  logic                               row_first_i,
    input  logic                               bank_i,
    input  logic [       LANES-1:0]            core_i,
    input  logic [       LANES-1:0]            halo_i,
    // Entries without their valid and core bits, two clocks after their row flags
    input  logic [       LANES-1:0][WIDTH-3:0] entry_i,
    input  logic                               show_i,
    output logic [         CAP-1:0][WIDTH-1:0] slot_o,
    output logic [DROP_COUNT_W-1:0]            trunc_o,
    output logic [DROP_COUNT_W-1:0]            drop_o
);

  localparam int unsigned SlotW = $clog2(CAP);
  localparam int unsigned CountW = $clog2(CAP + LANES + LANES + 1);
  localparam int unsigned RankW = $clog2(LANES + 1);

  typedef logic [CountW-1:0] count_t;
  typedef logic [RankW-1:0] rank_t;
  typedef logic [SlotW-1:0] slot_t;

  // Ranks within the row
  logic              rank_valid_q;
  logic              rank_first_q;
  logic              rank_bank_q;
  logic  [LANES-1:0] rank_core_q;
  logic  [LANES-1:0] rank_halo_q;
  rank_t [LANES-1:0] core_before_q;
  rank_t [LANES-1:0] halo_before_q;
  rank_t             core_total_q;
  rank_t             halo_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q  <= 1'b0;
      rank_first_q  <= 1'b0;
      rank_bank_q   <= 1'b0;
      rank_core_q   <= '0;
      rank_halo_q   <= '0;
      core_before_q <= '0;
      halo_before_q <= '0;
      core_total_q  <= '0;
      halo_total_q  <= '0;
    end else begin
      rank_valid_q <= row_valid_i;
      rank_first_q <= row_valid_i && row_first_i;
      rank_bank_q  <= bank_i;
      rank_core_q  <= row_valid_i ? core_i : '0;
      rank_halo_q  <= row_valid_i ? halo_i : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        core_before_q[lane] <= rank_t'($countones(core_i & (((LANES)'(1) << lane) - 1'b1)));
        halo_before_q[lane] <= rank_t'($countones(halo_i & (((LANES)'(1) << lane) - 1'b1)));
      end
      core_total_q <= rank_t'($countones(core_i));
      halo_total_q <= rank_t'($countones(halo_i));
    end
  end

  // Slots from the running counts
  count_t nc_q;
  count_t nh_q;
  count_t nc;
  count_t nh;
  count_t nc_next;
  count_t used_next;
  logic [LANES-1:0] core_write;
  logic [LANES-1:0] halo_write;
  slot_t [LANES-1:0] core_slot;
  slot_t [LANES-1:0] halo_slot;

  always_comb begin
    count_t core_end;
    count_t used_end;

    nc = rank_first_q ? '0 : nc_q;
    nh = rank_first_q ? '0 : nh_q;
    for (int lane = 0; lane < LANES; lane++) begin
      core_write[lane] = rank_core_q[lane] && nc + count_t'(core_before_q[lane]) < count_t'(CAP);
      core_slot[lane] = slot_t'(nc + count_t'(core_before_q[lane]));
      halo_write[lane] = rank_halo_q[lane] && nc + nh + count_t'(core_before_q[lane])
          + count_t'(halo_before_q[lane]) < count_t'(CAP);
      halo_slot[lane] = slot_t'(count_t'(CAP - 1) - nh - count_t'(halo_before_q[lane]));
    end
    core_end  = nc + count_t'(core_total_q);
    used_end  = nc + nh + count_t'(core_total_q) + count_t'(halo_total_q);
    nc_next   = core_end < count_t'(CAP) ? core_end : count_t'(CAP);
    used_next = used_end < count_t'(CAP) ? used_end : count_t'(CAP);
  end

  logic               write_valid_q;
  logic               write_first_q;
  logic               write_bank_q;
  logic   [LANES-1:0] core_write_q;
  logic   [LANES-1:0] halo_write_q;
  slot_t  [LANES-1:0] core_slot_q;
  slot_t  [LANES-1:0] halo_slot_q;
  count_t             trunc_step_q;
  count_t             drop_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nc_q          <= '0;
      nh_q          <= '0;
      write_valid_q <= 1'b0;
      write_first_q <= 1'b0;
      write_bank_q  <= 1'b0;
      core_write_q  <= '0;
      halo_write_q  <= '0;
      core_slot_q   <= '0;
      halo_slot_q   <= '0;
      trunc_step_q  <= '0;
      drop_step_q   <= '0;
    end else begin
      if (rank_valid_q) begin
        nc_q <= nc_next;
        nh_q <= used_next - nc_next;
      end
      write_valid_q <= rank_valid_q;
      write_first_q <= rank_first_q;
      write_bank_q  <= rank_bank_q;
      core_write_q  <= core_write;
      halo_write_q  <= halo_write;
      core_slot_q   <= core_slot;
      halo_slot_q   <= halo_slot;
      // Copies that arrived and were not kept, evictions included
      trunc_step_q  <= nc + count_t'(core_total_q) - nc_next;
      drop_step_q   <= count_t'(halo_total_q) + nh - (used_next - nc_next);
    end
  end

  // Bank write, one copy per slot. A halo copy that is stored and evicted within one row meets
  // its evicting core copy here, and the core copy wins.
  for (genvar slot = 0; slot < CAP; slot++) begin : g_slot
    logic [LANES-1:0] core_pick;
    logic [LANES-1:0] halo_pick;
    logic [LANES-1:0] pick;
    logic             core_hit;
    logic [WIDTH-3:0] payload;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign core_pick[lane] = core_write_q[lane] && core_slot_q[lane] == slot_t'(slot);
      assign halo_pick[lane] = halo_write_q[lane] && halo_slot_q[lane] == slot_t'(slot);
    end

    assign core_hit = |core_pick;
    assign pick = core_hit ? core_pick : halo_pick;

    always_comb begin
      payload = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        payload |= pick[lane] ? entry_i[lane] : '0;
      end
    end

    // Only the valid bits are reset and cleared. A body is loaded on a write alone and is never
    // shown while its valid bit is clear.
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic             write;
      logic             clear;
      logic             valid_q;
      logic [WIDTH-2:0] body_q;

      assign write = write_valid_q && write_bank_q == 1'(bank) && pick != '0;
      assign clear = write_valid_q && write_bank_q == 1'(bank) && write_first_q && pick == '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else if (write) begin
          valid_q <= 1'b1;
        end else if (clear) begin
          valid_q <= 1'b0;
        end
      end

      always_ff @(posedge clk_i) begin
        if (write) begin
          body_q <= {core_hit, payload};
        end
      end
    end

    assign slot_o[slot] = show_i ? (g_bank[1].valid_q ? {1'b1, g_bank[1].body_q} : '0)
        : (g_bank[0].valid_q ? {1'b1, g_bank[0].body_q} : '0);

    `BPF_ASSERT(OneCorePerSlot, $onehot0(core_pick), clk_i, rst_ni)
    `BPF_ASSERT(OneHaloPerSlot, $onehot0(halo_pick), clk_i, rst_ni)
  end

  // Event counts
  logic [DROP_COUNT_W-1:0] trunc_q;
  logic [DROP_COUNT_W-1:0] drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trunc_q <= '0;
      drop_q  <= '0;
    end else if (write_valid_q) begin
      trunc_q <= (write_first_q ? '0 : trunc_q) + DROP_COUNT_W'(trunc_step_q);
      drop_q  <= (write_first_q ? '0 : drop_q) + DROP_COUNT_W'(drop_step_q);
    end
  end

  assign trunc_o = trunc_q;
  assign drop_o  = drop_q;

  `BPF_ASSERT(CountsWithinCapacity, nc_q + nh_q <= count_t'(CAP), clk_i, rst_ni)
  `BPF_ASSERT(CoreAndHaloApart, (rank_core_q & rank_halo_q) == '0, clk_i, rst_ni)
  `BPF_ASSERT(StepsFit, trunc_step_q + drop_step_q <= count_t'(LANES), clk_i, rst_ni)
  `BPF_ASSERT(
      TruncCountNoWrap,
      write_valid_q && !write_first_q |-> {1'b0, trunc_q} + (DROP_COUNT_W + 1)'(trunc_step_q) < (1 << DROP_COUNT_W),
      clk_i, rst_ni)
  `BPF_ASSERT(
      DropCountNoWrap,
      write_valid_q && !write_first_q |-> {1'b0, drop_q} + (DROP_COUNT_W + 1)'(drop_step_q) < (1 << DROP_COUNT_W),
      clk_i, rst_ni)
  `BPF_COVER(HaloEvicted, rank_valid_q && nc + nh == count_t'(CAP) && nh != '0 && rank_core_q != '0,
             clk_i, rst_ni)

endmodule
