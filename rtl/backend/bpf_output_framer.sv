// Output framer: buffers the merged pairs and sends each event as 66 words on the three output
// links. Link 0 takes the even ranks and link 1 the odd ranks into its own output buffer, in the
// bank of the event's sequence parity. The vertex and error words are fixed at the frame strobe,
// and from the out strobe the buffers are read so that word 0 leaves OUT_LEAD clocks later,
// followed by the 64 candidates and the trailer with the CRC of the words actually sent. Link 2
// sends the object stage's bank on the same clocks, null words after it, and its own trailer.

`include "bpf_assert.svh"

module bpf_output_framer (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  bpf_pkg::bpf_sched_t                                    sched_i,
    input  logic                                                   merge_valid_i,
    input  logic                     [                        5:0] merge_index_i,
    input  bpf_pkg::bpf_cand_t       [                        1:0] merge_data_i,
    input  bpf_pkg::bpf_tag_t                                      merge_tag_i,
    input  bpf_pkg::bpf_vertex_t                                   vertex_i,
    input  logic                                                   vertex_valid_i,
    input  bpf_pkg::bpf_tag_t                                      vertex_tag_i,
    input  bpf_pkg::bpf_error_word_t                               err_word_i,
    input  logic                                                   err_word_valid_i,
    input  bpf_pkg::bpf_tag_t                                      err_word_tag_i,
    input  bpf_pkg::bpf_word_t       [bpf_pkg::OBJ_LIVE_WORDS-1:0] obj_bank_i,
    input  bpf_pkg::bpf_tag_t                                      obj_bank_tag_i,
    output bpf_pkg::bpf_word_t       [     bpf_pkg::OUT_LINKS-1:0] out_data_o,
    output logic                     [     bpf_pkg::OUT_LINKS-1:0] out_valid_o,
    output logic                     [     bpf_pkg::OUT_LINKS-1:0] out_ctrl_o,
    output logic                     [                        1:0] ob_corrected_o,
    output logic                     [                        1:0] ob_uncorrectable_o,
    output logic                                                   event_sent_o
);

  import bpf_pkg::*;

  localparam int unsigned Pairs = GLOBAL_TOP / 2;
  localparam int unsigned LastWord = OUT_WORDS - 1;
  localparam int unsigned VertexSlots = 4;
  localparam int unsigned ObjIndexW = $clog2(OBJ_LIVE_WORDS);

  typedef logic [6:0] word_index_t;

  if (OUT_LEAD != 2) begin : g_lead_check
    $error("bpf_output_framer reads the buffers exactly two clocks ahead of word 0");
  end

  // Merged pairs into the buffers
  logic            merge_q;
  logic      [6:0] merge_addr_q;
  bpf_cand_t [1:0] merge_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q      <= 1'b0;
      merge_addr_q <= '0;
    end else begin
      merge_q      <= merge_valid_i;
      merge_addr_q <= {merge_tag_i.seq[0], merge_index_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_i) begin
      merge_data_q <= merge_data_i;
    end
  end

  // Vertex of every event in flight, by sequence number
  bpf_vertex_t [VertexSlots-1:0] vertex_q;
  bpf_tag_t    [VertexSlots-1:0] vertex_tag_q;
  logic        [VertexSlots-1:0] vertex_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vertex_held_q <= '0;
    end else if (vertex_valid_i) begin
      vertex_held_q[vertex_tag_i.seq[1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vertex_valid_i) begin
      vertex_q[vertex_tag_i.seq[1:0]]     <= vertex_i;
      vertex_tag_q[vertex_tag_i.seq[1:0]] <= vertex_tag_i;
    end
  end

  // Vertex and error words at the frame strobe
  bpf_tag_t         frame_tag_q;
  bpf_vertex_t      frame_vertex;
  bpf_vertex_word_t vertex_word;
  bpf_word_t        vertex_word_q;
  bpf_word_t        error_word_q;
  logic             error_due_q;

  assign frame_vertex = vertex_q[sched_i.frame.tag.seq[1:0]];

  always_comb begin
    vertex_word = '0;
    if (frame_vertex.valid) begin
      vertex_word.valid  = 1'b1;
      vertex_word.z      = frame_vertex.z;
      vertex_word.frac   = frame_vertex.frac;
      vertex_word.sum_pt = frame_vertex.sum_pt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_due_q <= 1'b0;
    end else begin
      error_due_q <= sched_i.frame.pulse;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_i.frame.pulse) begin
      frame_tag_q   <= sched_i.frame.tag;
      vertex_word_q <= vertex_word;
    end
    if (err_word_valid_i) begin
      error_word_q <= {3'b000, err_word_i[WORD_W-4:0]};
    end
  end

  // Buffer reads from the out strobe, one pair per clock
  logic           reading_q;
  logic     [5:0] read_pair_q;
  logic           read_bank_q;
  logic           read_en;
  logic     [6:0] read_addr;
  bpf_tag_t       out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q   <= 1'b0;
      read_pair_q <= '0;
      read_bank_q <= 1'b0;
    end else if (sched_i.out.pulse) begin
      reading_q   <= 1'b1;
      read_pair_q <= 6'd1;
      read_bank_q <= sched_i.out.tag.seq[0];
    end else if (reading_q) begin
      reading_q   <= (read_pair_q != 6'(Pairs - 1));
      read_pair_q <= read_pair_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_i.out.pulse) begin
      out_tag_q <= sched_i.out.tag;
    end
  end

  assign read_en = sched_i.out.pulse || reading_q;
  assign read_addr = sched_i.out.pulse ? {sched_i.out.tag.seq[0], 6'd0} :
      {read_bank_q, read_pair_q};

  // Output buffers
  logic      [1:0] buffer_valid;
  bpf_word_t [1:0] buffer_data;
  logic      [1:0] buffer_uncorrectable;
  logic      [1:0] buffer_corrected;

  for (genvar link = 0; link < CAND_LINKS; link++) begin : g_link
    bpf_output_buffer u_buffer (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_en_i           (merge_q),
        .wr_addr_i         (merge_addr_q),
        .wr_data_i         (merge_data_q[link]),
        .rd_en_i           (read_en),
        .rd_addr_i         (read_addr),
        .rd_valid_o        (buffer_valid[link]),
        .rd_data_o         (buffer_data[link]),
        .rd_uncorrectable_o(buffer_uncorrectable[link]),
        .corrected_o       (buffer_corrected[link])
    );
  end

  // Word sequence: word 0, the 64 candidates as they come out of the buffers, the trailer
  logic                               sending_q;
  word_index_t                        word_q;
  bpf_word_t   [ OUT_LINKS-1:0]       out_data_q;
  logic                               out_valid_q;
  logic        [ OUT_LINKS-1:0]       out_ctrl_q;
  logic        [ OUT_LINKS-1:0][31:0] crc_q;
  logic        [ OUT_LINKS-1:0][31:0] crc_next;
  logic        [CAND_LINKS-1:0]       late_q;
  logic                               event_sent_q;
  bpf_word_t   [ OUT_LINKS-1:0]       first_word;
  bpf_word_t   [ OUT_LINKS-1:0]       body_word;
  bpf_word_t   [ OUT_LINKS-1:0]       trailer_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      word_q    <= '0;
    end else if (sched_i.out.pulse) begin
      sending_q <= 1'b1;
      word_q    <= '0;
    end else if (sending_q) begin
      sending_q <= (word_q != word_index_t'(LastWord));
      word_q    <= word_q + 1'b1;
    end
  end

  // Candidate links
  for (genvar link = 0; link < CAND_LINKS; link++) begin : g_cand_words
    bpf_out_trailer_t trailer;

    always_comb begin
      trailer            = '0;
      trailer.crc        = ~crc_next[link];
      trailer.epoch      = out_tag_q.epoch;
      trailer.late_error = late_q[link];
      trailer.slot       = out_tag_q.slot;
      trailer.bx         = out_tag_q.bx;
      trailer.orbit      = out_tag_q.orbit[7:0];
    end

    // A word with a double-bit error goes out as a null word
    assign first_word[link]   = (link == 0) ? vertex_word_q : error_word_q;
    assign body_word[link]    = buffer_uncorrectable[link] ? '0 : buffer_data[link];
    assign trailer_word[link] = trailer;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_q[link] <= 1'b0;
      end else if (sending_q && word_q == '0) begin
        late_q[link] <= 1'b0;
      end else if (sending_q && word_q != word_index_t'(LastWord)) begin
        late_q[link] <= late_q[link] || buffer_uncorrectable[link];
      end
    end
  end

  // Objects link
  bpf_word_t        [2**ObjIndexW-1:0] obj_words;
  bpf_obj_trailer_t                    obj_trailer;

  always_comb begin
    obj_words                     = '0;
    obj_words[OBJ_LIVE_WORDS-1:0] = obj_bank_i;
  end

  always_comb begin
    obj_trailer             = '0;
    obj_trailer.crc         = ~crc_next[OBJ_LINK];
    obj_trailer.epoch       = out_tag_q.epoch;
    obj_trailer.late_error0 = late_q[0];
    obj_trailer.late_error1 = late_q[1];
    obj_trailer.slot        = out_tag_q.slot;
    obj_trailer.bx          = out_tag_q.bx;
    obj_trailer.orbit       = out_tag_q.orbit[6:0];
  end

  assign first_word[OBJ_LINK] = obj_words[0];
  assign body_word[OBJ_LINK] = (word_q < word_index_t'(OBJ_LIVE_WORDS)) ?
      obj_words[word_q[ObjIndexW-1:0]] : '0;
  assign trailer_word[OBJ_LINK] = obj_trailer;

  // Frame and CRC of every link
  for (genvar link = 0; link < OUT_LINKS; link++) begin : g_frame
    bpf_crc32_64 u_crc (
        .crc_i (crc_q[link]),
        .data_i(out_data_q[link]),
        .crc_o (crc_next[link])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_data_q[link] <= '0;
        out_ctrl_q[link] <= 1'b0;
        crc_q[link]      <= '1;
      end else if (!sending_q) begin
        out_data_q[link] <= '0;
        out_ctrl_q[link] <= 1'b0;
      end else if (word_q == '0) begin
        out_data_q[link] <= first_word[link];
        out_ctrl_q[link] <= 1'b1;
        crc_q[link]      <= '1;
      end else if (word_q == word_index_t'(LastWord)) begin
        out_data_q[link] <= trailer_word[link];
        out_ctrl_q[link] <= 1'b1;
      end else begin
        out_data_q[link] <= body_word[link];
        out_ctrl_q[link] <= 1'b0;
        crc_q[link]      <= crc_next[link];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      event_sent_q <= 1'b0;
    end else begin
      out_valid_q  <= sending_q;
      event_sent_q <= sending_q && (word_q == word_index_t'(LastWord));
    end
  end

  assign out_data_o   = out_data_q;
  assign out_valid_o  = {OUT_LINKS{out_valid_q}};
  assign out_ctrl_o   = out_ctrl_q;
  assign event_sent_o = event_sent_q;

  // ECC counts of both links
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ob_corrected_o     <= '0;
      ob_uncorrectable_o <= '0;
    end else begin
      ob_corrected_o     <= 2'(buffer_corrected[0]) + 2'(buffer_corrected[1]);
      ob_uncorrectable_o <= 2'(buffer_uncorrectable[0]) + 2'(buffer_uncorrectable[1]);
    end
  end

  // Tags at every handoff
  bpf_tag_t [1:0] bank_tag_q;
  logic     [1:0] bank_full_q;
  bpf_tag_t       merge_tag_q;
  logic     [5:0] merge_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_full_q  <= '0;
      merge_next_q <= '0;
    end else if (merge_valid_i) begin
      merge_next_q <= merge_index_i + 1'b1;
      if (merge_index_i == '0) begin
        bank_full_q[merge_tag_i.seq[0]] <= 1'b0;
      end else if (merge_index_i == 6'(Pairs - 1)) begin
        bank_full_q[merge_tag_i.seq[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_i && merge_index_i == '0) begin
      bank_tag_q[merge_tag_i.seq[0]] <= merge_tag_i;
      merge_tag_q                    <= merge_tag_i;
    end
  end

  `BPF_ASSERT(
      MergeInOrder,
      merge_valid_i && merge_index_i != '0 |-> merge_index_i == merge_next_q && merge_tag_i == merge_tag_q,
      clk_i, rst_ni)
  `BPF_ASSERT(
      VertexHeld,
      sched_i.frame.pulse |-> vertex_held_q[sched_i.frame.tag.seq[1:0]] && vertex_tag_q[sched_i.frame.tag.seq[1:0]] == sched_i.frame.tag,
      clk_i, rst_ni)
  `BPF_ASSERT(ErrorWordOnTime, err_word_valid_i == error_due_q, clk_i, rst_ni)
  `BPF_ASSERT(ErrorWordTag, err_word_valid_i |-> err_word_tag_i == frame_tag_q, clk_i, rst_ni)
  `BPF_ASSERT(OutAfterFrame, sched_i.out.pulse |-> sched_i.out.tag == frame_tag_q, clk_i, rst_ni)
  `BPF_ASSERT(
      OutBankMerged,
      sched_i.out.pulse |-> bank_full_q[sched_i.out.tag.seq[0]] && bank_tag_q[sched_i.out.tag.seq[0]] == sched_i.out.tag,
      clk_i, rst_ni)
  `BPF_ASSERT(OutSpacing,
              sched_i.out.pulse |-> !reading_q && (!sending_q || word_q == word_index_t'(LastWord)),
              clk_i, rst_ni)
  `BPF_ASSERT(CandidateOnTime,
              sending_q && word_q != '0 && word_q != word_index_t'(LastWord) |-> &buffer_valid,
              clk_i, rst_ni)
  `BPF_ASSERT(ObjectBankTag,
              sending_q && word_q < word_index_t'(OBJ_LIVE_WORDS) |-> obj_bank_tag_i == out_tag_q,
              clk_i, rst_ni)
  `BPF_ASSERT_KNOWN(OutValidKnown, out_valid_q, clk_i, rst_ni)
  `BPF_ASSERT(OutDataKnown, out_valid_q |-> !$isunknown(out_data_q), clk_i, rst_ni)

  // Only the frame and out strobes are used here, and the bank tag only in assertions
  logic unused_sched;
  assign unused_sched = ^{sched_i, err_word_i[WORD_W-1-:3], out_tag_q.seq, obj_bank_tag_i};

endmodule
