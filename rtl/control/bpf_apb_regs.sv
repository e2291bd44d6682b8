// APB3 slave of the register block, in the pclk domain.
// Registers below 0x400 (identification, control, status, LINK_MASK and the shadow set) answer
// without wait states, apart from a CTRL write with a request bit set. Such a write raises one
// request level per bit and is held until the core has taken each of them, so a write that
// completes has reached the core and an APB reset after it can no longer lose it. Reads at 0x400
// and above go to the core through a four-phase request and acknowledge with the address and the
// data held stable, and a commit stays requested, with the shadow set locked, until its copy is
// done. The core raises a notice after each of its resets, which ends a waiting access with
// PSLVERR, aborts a commit and sets CONFIG_LOST. After an APB reset no handshake starts before
// the core reports that every request the reset cut has drained (apb_open_i).
//
// A CTRL write that an APB reset cuts is held over the reset and then continues. We must not
// raise again what the core took before the reset, so the core keeps a record of the requests it
// took in a write that has not completed (req_took_i), and we toggle a bit of req_done_o at the
// completion of every request write, which clears that record. The toggles live on the core
// reset rather than the APB reset, because a reset right after a completion must not take the
// completion back.

`include "bpf_assert.svh"

module bpf_apb_regs
  import bpf_pkg::*;
  import bpf_reg_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_SMALL
) (
    input  logic          pclk_i,
    input  logic          presetn_i,
    input  logic          psel_i,
    input  logic          penable_i,
    input  logic          pwrite_i,
    // Bits 1:0 of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  bpf_addr_t     paddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bpf_data_t     pwdata_i,
    output bpf_data_t     prdata_o,
    output logic          pready_o,
    output logic          pslverr_o,
    output bpf_cfg_t      shadow_o,
    output logic          commit_req_o,
    input  logic          commit_busy_i,
    input  logic          commit_ack_i,
    output logic          resync_req_o,
    input  logic          resync_ack_i,
    output logic          clear_req_o,
    input  logic          clear_ack_i,
    output logic          read_req_o,
    output bpf_addr_t     read_addr_o,
    input  logic          read_ack_i,
    input  bpf_data_t     read_data_i,
    input  logic          core_notice_i,
    output logic          core_notice_ack_o,
    input  logic          apb_open_i,
    input  logic          core_rst_ni,
    output bpf_ctrl_req_t req_done_o,
    input  bpf_ctrl_req_t req_seen_i,
    input  bpf_ctrl_req_t req_took_i
);

  localparam int unsigned NumLinks = num_links(BUILD);
  localparam int unsigned NumRegions = num_regions(BUILD);
  localparam bpf_data_t BuildValue = {16'd0, 8'(NumRegions), 8'(NumLinks)};

  typedef enum logic {
    COMMIT_IDLE,
    COMMIT_REQ
  } commit_state_e;

  typedef enum logic {
    CTRL_IDLE,
    CTRL_WAIT
  } ctrl_state_e;

  typedef enum logic {
    READ_IDLE,
    READ_WAIT
  } read_state_e;

  // Crossings from the core
  logic commit_busy;
  logic commit_ack;
  logic resync_ack;
  logic clear_ack;
  logic read_ack;
  logic core_down;
  logic apb_open;

  // The acknowledges start high so that a request after reset waits for a real low
  bpf_sync_2ff #(
      .WIDTH(5),
      .RESET_VALUE(5'b11111)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   ({commit_busy_i, commit_ack_i, resync_ack_i, clear_ack_i, read_ack_i}),
      .q_o   ({commit_busy, commit_ack, resync_ack, clear_ack, read_ack})
  );

  bpf_sync_2ff #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_notice_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   ({core_notice_i, apb_open_i}),
      .q_o   ({core_down, apb_open})
  );

  bpf_ctrl_req_t req_seen;
  bpf_ctrl_req_t req_took;

  bpf_sync_2ff #(
      .WIDTH(2 * $bits(bpf_ctrl_req_t)),
      .RESET_VALUE('0)
  ) u_record_sync (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   ({req_seen_i, req_took_i}),
      .q_o   ({req_seen, req_took})
  );

  // State
  bpf_cfg_t shadow_q;
  commit_state_e commit_state_q;
  logic commit_req_q;
  ctrl_state_e ctrl_state_q;
  bpf_ctrl_req_t ctrl_raised_q;
  bpf_ctrl_req_t req_done_q;
  logic setup_seen_q;
  logic abort_core_q;
  logic config_lost_q;
  read_state_e read_state_q;
  logic read_req_q;
  bpf_addr_t read_addr_q;
  logic notice_ack_q;
  logic [1:0] settle_q;
  logic notice_ref_q;

  // Access decode
  bpf_addr_t word_addr;
  logic access;
  logic core_space;
  logic local_mapped;
  logic local_read_only;
  logic shadow_reg;
  logic locked;
  bpf_data_t local_rdata;

  // Response enable, a flop of its own that rises on the first pclk_i edge after reset. The
  // outputs and the access decode hang on it rather than on the reset net, which fans out to
  // every register of the domain.
  logic resp_en_q;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      resp_en_q <= 1'b0;
    end else begin
      resp_en_q <= 1'b1;
    end
  end

  assign word_addr = {paddr_i[ADDR_W-1:2], 2'b00};
  assign access = psel_i && penable_i && resp_en_q;
  assign core_space = word_addr >= CORE_BASE;
  assign locked = commit_state_q != COMMIT_IDLE;

  always_comb begin
    local_mapped = 1'b1;
    local_read_only = 1'b0;
    shadow_reg = 1'b1;
    local_rdata = '0;
    if (word_addr >= REG_RES_THR && word_addr < REG_RES_THR_END) begin
      local_rdata[PT_W-1:0] = shadow_q.res_thr[word_addr[7:2]];
    end else if (word_addr >= REG_PU_MEDIAN && word_addr < REG_PU_MEDIAN_END) begin
      local_rdata[ALPHA_W-1:0] = shadow_q.pu_median[word_addr[4:2]];
    end else if (word_addr >= REG_PU_INVRMS && word_addr < REG_PU_INVRMS_END) begin
      local_rdata[15:0] = shadow_q.pu_invrms[word_addr[4:2]];
    end else begin
      case (word_addr)
        REG_ID: begin
          local_read_only = 1'b1;
          shadow_reg = 1'b0;
          local_rdata = ID_VALUE;
        end
        REG_BUILD: begin
          local_read_only = 1'b1;
          shadow_reg = 1'b0;
          local_rdata = BuildValue;
        end
        REG_CTRL: shadow_reg = 1'b0;
        REG_STATUS: begin
          shadow_reg = 1'b0;
          local_rdata[STATUS_COMMIT_PENDING] = locked;
          local_rdata[STATUS_ABORT_CORE] = abort_core_q;
          local_rdata[STATUS_CONFIG_LOST] = config_lost_q;
        end
        REG_LINK_MASK: local_rdata[MAX_LINKS-1:0] = shadow_q.link_mask;
        REG_TIMING: begin
          local_rdata[6:0]   = shadow_q.frame_offset;
          local_rdata[27:16] = shadow_q.bx_offset;
        end
        REG_LINK_QUAL: begin
          local_rdata[7:0]  = shadow_q.qual_count;
          local_rdata[15:8] = shadow_q.err_limit;
        end
        REG_VTX_CUT: begin
          local_rdata[2:0]   = shadow_q.vtx_qual_min;
          local_rdata[31:16] = shadow_q.vtx_pt_min;
        end
        REG_VTX_SAT: local_rdata[PT_W-1:0] = shadow_q.vtx_pt_sat;
        REG_LINK_LIMIT: begin
          local_rdata[7:0]   = shadow_q.limit_had;
          local_rdata[15:8]  = shadow_q.limit_em;
          local_rdata[23:16] = shadow_q.limit_mu;
        end
        REG_PU_ZCUT: local_rdata[Z0_W-1:0] = shadow_q.pu_zcut;
        REG_NEUTRAL_PT_MIN: local_rdata[PT_W-1:0] = shadow_q.neutral_pt_min;
        REG_DISP_D0: local_rdata[D0_MAG_W-1:0] = shadow_q.disp_d0;
        REG_DISP_ZCUT: local_rdata[Z0_W-1:0] = shadow_q.disp_zcut;
        REG_JET_SEED_PT: local_rdata[PT_W-1:0] = shadow_q.jet_seed_pt;
        REG_JET_PT_MIN: local_rdata[PT_W-1:0] = shadow_q.jet_pt_min;
        REG_TAU_SIGNAL_DR2: local_rdata[TAU_DR2_W-1:0] = shadow_q.tau_signal_dr2;
        REG_TAU_PT_MIN: local_rdata[PT_W-1:0] = shadow_q.tau_pt_min;
        REG_TAU_PI0_PT: local_rdata[PT_W-1:0] = shadow_q.tau_pi0_pt;
        REG_TAU_ISO: local_rdata[TAU_ISO_W-1:0] = shadow_q.tau_iso;
        default: begin
          local_mapped = 1'b0;
          shadow_reg   = 1'b0;
        end
      endcase
    end
  end

  // Response
  logic ctrl_write;
  logic write_error;
  logic write_ok;
  logic read_core;
  logic read_done;
  logic read_fail;
  logic read_start;

  // CTRL requests. A write with request bits raises them once the handshakes of those bits are
  // back at zero, and completes once the core has taken every one. A core reset ends it at once.
  // A write held over an APB reset, whose access phase comes with no setup phase since the
  // reset, leaves out what the core took before the reset.
  bpf_ctrl_req_t ctrl_bits;
  bpf_ctrl_req_t ctrl_skip;
  bpf_ctrl_req_t ctrl_raise_bits;
  logic ctrl_request;
  logic ctrl_free;
  logic ctrl_raise;
  logic ctrl_taken;
  logic ctrl_end;
  logic ctrl_complete;

  assign ctrl_write = word_addr == REG_CTRL;
  assign read_core  = access && !pwrite_i && core_space && core_mapped(word_addr);

  always_comb begin
    write_error = 1'b0;
    if (core_space || !local_mapped || local_read_only) begin
      write_error = 1'b1;
    end else if (shadow_reg && locked) begin
      write_error = 1'b1;
    end else if (ctrl_write) begin
      if (pwdata_i[CTRL_COMMIT] && locked) begin
        write_error = 1'b1;
      end
      if ((pwdata_i[CTRL_RESYNC] || pwdata_i[CTRL_CLEAR]) && core_down) begin
        write_error = 1'b1;
      end
    end
  end

  assign ctrl_bits = bpf_ctrl_req_t'(pwdata_i[$bits(bpf_ctrl_req_t)-1:0]);
  assign ctrl_skip = setup_seen_q ? '0 : ctrl_bits & req_took;
  assign ctrl_raise_bits = ctrl_bits & ~ctrl_skip;

  assign ctrl_request = access && pwrite_i && ctrl_write && !write_error && !core_down &&
      ctrl_bits != '0;
  assign ctrl_free = apb_open && (req_seen & ctrl_bits) == (req_done_q & ctrl_bits) &&
      !(ctrl_raise_bits.resync && resync_ack) && !(ctrl_raise_bits.clear && clear_ack) &&
      !(ctrl_raise_bits.commit && (commit_busy || commit_ack));
  assign ctrl_raise = ctrl_request && ctrl_state_q == CTRL_IDLE && ctrl_free;
  assign ctrl_taken = ctrl_state_q == CTRL_WAIT && (!ctrl_raised_q.resync || resync_ack) &&
      (!ctrl_raised_q.clear || clear_ack) && (!ctrl_raised_q.commit || commit_busy);
  assign ctrl_end = ctrl_state_q == CTRL_WAIT && (!ctrl_request || ctrl_taken);
  assign ctrl_complete = ctrl_end && ctrl_request;

  assign write_ok = access && pwrite_i && !write_error && (!ctrl_request || ctrl_taken);
  assign read_start = read_core && read_state_q == READ_IDLE && !core_down && !read_ack && apb_open;
  assign read_fail = read_core && core_down;
  assign read_done = read_core && read_state_q == READ_WAIT && read_ack && !core_down;

  always_comb begin
    pready_o  = 1'b1;
    pslverr_o = 1'b0;
    prdata_o  = '0;
    if (!access) begin
      pready_o = resp_en_q;
    end else if (pwrite_i) begin
      pready_o  = !ctrl_request || ctrl_taken;
      pslverr_o = write_error;
    end else if (!core_space) begin
      pslverr_o = !local_mapped;
      prdata_o  = local_rdata;
    end else if (!core_mapped(word_addr) || read_fail) begin
      pslverr_o = 1'b1;
    end else if (read_done) begin
      prdata_o = read_data_i;
    end else begin
      pready_o = 1'b0;
    end
  end

  // Shadow set
  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      shadow_q <= CFG_RESET;
    end else if (write_ok) begin
      if (word_addr >= REG_RES_THR && word_addr < REG_RES_THR_END) begin
        shadow_q.res_thr[word_addr[7:2]] <= pwdata_i[PT_W-1:0];
      end else if (word_addr >= REG_PU_MEDIAN && word_addr < REG_PU_MEDIAN_END) begin
        shadow_q.pu_median[word_addr[4:2]] <= pwdata_i[ALPHA_W-1:0];
      end else if (word_addr >= REG_PU_INVRMS && word_addr < REG_PU_INVRMS_END) begin
        shadow_q.pu_invrms[word_addr[4:2]] <= pwdata_i[15:0];
      end else begin
        case (word_addr)
          REG_LINK_MASK: shadow_q.link_mask <= pwdata_i[MAX_LINKS-1:0];
          REG_TIMING: begin
            shadow_q.frame_offset <= pwdata_i[6:0];
            shadow_q.bx_offset <= pwdata_i[27:16];
          end
          REG_LINK_QUAL: begin
            shadow_q.qual_count <= pwdata_i[7:0];
            shadow_q.err_limit  <= pwdata_i[15:8];
          end
          REG_VTX_CUT: begin
            shadow_q.vtx_qual_min <= pwdata_i[2:0];
            shadow_q.vtx_pt_min   <= pwdata_i[31:16];
          end
          REG_VTX_SAT: shadow_q.vtx_pt_sat <= pwdata_i[PT_W-1:0];
          REG_LINK_LIMIT: begin
            shadow_q.limit_had <= pwdata_i[7:0];
            shadow_q.limit_em  <= pwdata_i[15:8];
            shadow_q.limit_mu  <= pwdata_i[23:16];
          end
          REG_PU_ZCUT: shadow_q.pu_zcut <= pwdata_i[Z0_W-1:0];
          REG_NEUTRAL_PT_MIN: shadow_q.neutral_pt_min <= pwdata_i[PT_W-1:0];
          REG_DISP_D0: shadow_q.disp_d0 <= pwdata_i[D0_MAG_W-1:0];
          REG_DISP_ZCUT: shadow_q.disp_zcut <= pwdata_i[Z0_W-1:0];
          REG_JET_SEED_PT: shadow_q.jet_seed_pt <= pwdata_i[PT_W-1:0];
          REG_JET_PT_MIN: shadow_q.jet_pt_min <= pwdata_i[PT_W-1:0];
          REG_TAU_SIGNAL_DR2: shadow_q.tau_signal_dr2 <= pwdata_i[TAU_DR2_W-1:0];
          REG_TAU_PT_MIN: shadow_q.tau_pt_min <= pwdata_i[PT_W-1:0];
          REG_TAU_PI0_PT: shadow_q.tau_pi0_pt <= pwdata_i[PT_W-1:0];
          REG_TAU_ISO: shadow_q.tau_iso <= pwdata_i[TAU_ISO_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign shadow_o = shadow_q;

  // Requests of a CTRL write
  logic commit_write;

  assign commit_write = write_ok && ctrl_write && pwdata_i[CTRL_COMMIT];

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      ctrl_state_q  <= CTRL_IDLE;
      ctrl_raised_q <= '0;
    end else if (ctrl_raise) begin
      ctrl_state_q  <= CTRL_WAIT;
      ctrl_raised_q <= ctrl_raise_bits;
    end else if (ctrl_end) begin
      ctrl_state_q  <= CTRL_IDLE;
      ctrl_raised_q <= '0;
    end
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      setup_seen_q <= 1'b0;
    end else if (psel_i && !penable_i) begin
      setup_seen_q <= 1'b1;
    end
  end

  // Completions, on the core reset
  always_ff @(posedge pclk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      req_done_q <= '0;
    end else if (ctrl_complete) begin
      req_done_q <= req_done_q ^ ctrl_bits;
    end
  end

  assign req_done_o = req_done_q;

  // Core notice, trusted two clocks after reset, before which the synchronizer shows its reset
  // value. A notice already present then came with a reset of both domains, which loses nothing.
  logic notice_rise;

  assign notice_rise = settle_q[1] && core_down && !notice_ref_q;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      settle_q <= '0;
      notice_ref_q <= 1'b1;
      notice_ack_q <= 1'b0;
    end else begin
      settle_q <= {settle_q[0], 1'b1};
      notice_ref_q <= settle_q[1] ? core_down : 1'b1;
      notice_ack_q <= core_down && !commit_req_q && !ctrl_raised_q.resync &&
          !ctrl_raised_q.clear && !read_req_q;
    end
  end

  assign core_notice_ack_o = notice_ack_q;

  // Commit handshake. The request rises with the write, and the commit is pending from the
  // write's completion until the copy is acknowledged. A write that ends with PSLVERR drops it.
  logic commit_abort;
  logic commit_done;

  // A commit written while the core is in reset is aborted at once
  assign commit_abort = (locked || commit_write) && core_down;
  assign commit_done  = commit_state_q == COMMIT_REQ && commit_ack && !core_down;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      commit_state_q <= COMMIT_IDLE;
      commit_req_q   <= 1'b0;
    end else if (commit_abort) begin
      commit_state_q <= COMMIT_IDLE;
      commit_req_q   <= 1'b0;
    end else if (ctrl_raise && ctrl_raise_bits.commit) begin
      commit_req_q <= 1'b1;
    end else if (ctrl_end && ctrl_raised_q.commit) begin
      if (commit_write) begin
        commit_state_q <= COMMIT_REQ;
      end else begin
        commit_req_q <= 1'b0;
      end
    end else if (commit_done) begin
      commit_state_q <= COMMIT_IDLE;
      commit_req_q   <= 1'b0;
    end
  end

  // Status bits
  logic abort_core_clear;

  assign abort_core_clear = write_ok && word_addr == REG_STATUS && pwdata_i[STATUS_ABORT_CORE];

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      abort_core_q  <= 1'b0;
      config_lost_q <= 1'b0;
    end else begin
      if (commit_abort) begin
        abort_core_q <= 1'b1;
      end else if (commit_done || abort_core_clear) begin
        abort_core_q <= 1'b0;
      end
      if (notice_rise) begin
        config_lost_q <= 1'b1;
      end else if (commit_done) begin
        config_lost_q <= 1'b0;
      end
    end
  end

  // Core register reads
  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      read_state_q <= READ_IDLE;
      read_req_q   <= 1'b0;
      read_addr_q  <= '0;
    end else if (core_down) begin
      read_state_q <= READ_IDLE;
      read_req_q   <= 1'b0;
    end else if (read_start) begin
      read_state_q <= READ_WAIT;
      read_req_q   <= 1'b1;
      read_addr_q  <= word_addr;
    end else if (read_state_q == READ_WAIT && read_ack) begin
      read_state_q <= READ_IDLE;
      read_req_q   <= 1'b0;
    end
  end

  assign commit_req_o = commit_req_q;
  assign resync_req_o = ctrl_raised_q.resync;
  assign clear_req_o  = ctrl_raised_q.clear;
  assign read_req_o   = read_req_q;
  assign read_addr_o  = read_addr_q;

  // Assertions
  `BPF_ASSERT(ReadHeld,
              read_state_q == READ_WAIT |-> access && !pwrite_i && word_addr == read_addr_q,
              pclk_i, presetn_i)
  `BPF_ASSERT(ReadAddrStable, read_req_q && $past(read_req_q) |-> $stable(read_addr_q), pclk_i,
              presetn_i)
  `BPF_ASSERT(CommitLockedWhileRequest, commit_req_q |-> locked || ctrl_state_q == CTRL_WAIT,
              pclk_i, presetn_i)
  `BPF_ASSERT(ShadowStableWhileRequested,
              commit_req_q && $past(commit_req_q) |-> $stable(shadow_q), pclk_i, presetn_i)
  `BPF_ASSERT(CtrlHeld, ctrl_state_q == CTRL_WAIT |-> access && pwrite_i && ctrl_write, pclk_i,
              presetn_i)
  `BPF_ASSERT(RequestOnlyInCtrlWrite, ctrl_raised_q != '0 |-> ctrl_state_q == CTRL_WAIT, pclk_i,
              presetn_i)
  `BPF_ASSERT(CtrlBitsHeld, ctrl_state_q == CTRL_WAIT |-> $stable(ctrl_bits), pclk_i, presetn_i)
  `BPF_ASSERT(RaisedWithinWrite, (ctrl_raised_q & ~ctrl_bits) == '0, pclk_i, presetn_i)
  `BPF_ASSERT(DoneOnlyOnCompletion, req_done_q != $past(req_done_q) |-> $past(ctrl_complete),
              pclk_i, presetn_i && core_rst_ni)
  `BPF_ASSERT(NoticeAckAfterRequestsDrop, notice_ack_q |-> !commit_req_q && !read_req_q, pclk_i,
              presetn_i)
  `BPF_ASSERT_KNOWN(PreadyKnown, pready_o, pclk_i, presetn_i)

endmodule
