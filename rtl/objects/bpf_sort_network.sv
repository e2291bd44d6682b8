// Batcher odd-even merge sort with a register after every layer, highest key first. The key is
// the top KEY_W bits of an element, and the rest of the element travels with it.

`include "bpf_assert.svh"

module bpf_sort_network #(
    parameter int unsigned COUNT = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned KEY_W = WIDTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        in_valid_i,
    input  logic [COUNT-1:0][WIDTH-1:0] elements_i,
    output logic                        out_valid_o,
    output logic [COUNT-1:0][WIDTH-1:0] elements_o
);

  localparam int unsigned LogCount = $clog2(COUNT);
  localparam int unsigned Layers = LogCount * (LogCount + 1) / 2;

  if (COUNT != (1 << LogCount) || COUNT < 2 || KEY_W == 0 || KEY_W > WIDTH) begin : g_bad_params
    $error("COUNT must be a power of two, and KEY_W from 1 to WIDTH");
  end

  typedef logic [WIDTH-1:0] element_t;
  // Partner of an element in one layer of the network, the element itself when it has none
  function automatic int unsigned partner(int unsigned layer, int unsigned element);
    int unsigned index;
    index = 0;
    for (int unsigned merge = 0; merge < LogCount; merge++) begin
      for (int step = int'(merge); step >= 0; step--) begin
        if (index == layer) begin
          int unsigned span;
          int unsigned first;
          span  = 1 << step;
          first = (step == int'(merge)) ? 0 : span;
          for (int unsigned base = first; base + span < COUNT; base += 2 * span) begin
            for (int unsigned offset = 0; offset < span; offset++) begin
              int unsigned upper;
              int unsigned lower;
              upper = base + offset;
              lower = upper + span;
              if (lower < COUNT && (upper >> (merge + 1)) == (lower >> (merge + 1))) begin
                if (upper == element) return lower;
                if (lower == element) return upper;
              end
            end
          end
        end
        index++;
      end
    end
    return element;
  endfunction

  element_t [Layers:0][COUNT-1:0] stage;
  logic     [Layers:0]            valid;

  assign stage[0] = elements_i;
  assign valid[0] = in_valid_i;

  // Compare-and-swap layers
  for (genvar layer = 0; layer < Layers; layer++) begin : g_layer
    for (genvar element = 0; element < COUNT; element++) begin : g_element
      localparam int unsigned Other = partner(layer, element);

      element_t next;
      element_t next_q;

      if (Other == element) begin : g_wire
        assign next = stage[layer][element];
      end else begin : g_swap
        localparam int unsigned Upper = (Other < element) ? Other : element;
        localparam int unsigned Lower = (Other < element) ? element : Other;

        // Both elements of a pair use the same compare, so it is built once
        logic swap;
        assign swap = stage[layer][Lower][WIDTH-1-:KEY_W] > stage[layer][Upper][WIDTH-1-:KEY_W];
        assign next = swap ? stage[layer][Other] : stage[layer][element];
      end

      always_ff @(posedge clk_i) begin
        next_q <= next;
      end

      assign stage[layer+1][element] = next_q;
    end

    logic valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid[layer];
      end
    end

    assign valid[layer+1] = valid_q;
  end

  assign elements_o  = stage[Layers];
  assign out_valid_o = valid[Layers];

  for (genvar element = 0; element + 1 < COUNT; element++) begin : g_order_check
    `BPF_ASSERT(KeysInOrder,
                out_valid_o |-> elements_o[element][WIDTH-1-:KEY_W] >= elements_o[element+1][WIDTH-1-:KEY_W],
                clk_i, rst_ni)
  end

  `BPF_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_o, clk_i, rst_ni)

endmodule
