// Register map of the APB slave, shared by the register block and the error controller
package bpf_reg_pkg;

  // Each unit uses only part of the map
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;

  typedef logic [ADDR_W-1:0] bpf_addr_t;
  typedef logic [DATA_W-1:0] bpf_data_t;

  // APB-domain registers
  localparam bpf_addr_t REG_ID = 12'h000;
  localparam bpf_addr_t REG_BUILD = 12'h004;
  localparam bpf_addr_t REG_CTRL = 12'h008;
  localparam bpf_addr_t REG_STATUS = 12'h00C;
  localparam bpf_addr_t REG_LINK_MASK = 12'h010;
  localparam bpf_addr_t REG_TIMING = 12'h014;
  localparam bpf_addr_t REG_LINK_QUAL = 12'h018;
  localparam bpf_addr_t REG_VTX_CUT = 12'h01C;
  localparam bpf_addr_t REG_VTX_SAT = 12'h020;
  localparam bpf_addr_t REG_LINK_LIMIT = 12'h024;
  localparam bpf_addr_t REG_PU_ZCUT = 12'h028;
  localparam bpf_addr_t REG_NEUTRAL_PT_MIN = 12'h02C;
  localparam bpf_addr_t REG_DISP_D0 = 12'h030;
  localparam bpf_addr_t REG_DISP_ZCUT = 12'h034;
  localparam bpf_addr_t REG_PU_MEDIAN = 12'h040;
  localparam bpf_addr_t REG_PU_INVRMS = 12'h060;
  localparam bpf_addr_t REG_JET_SEED_PT = 12'h080;
  localparam bpf_addr_t REG_JET_PT_MIN = 12'h084;
  localparam bpf_addr_t REG_TAU_SIGNAL_DR2 = 12'h088;
  localparam bpf_addr_t REG_TAU_PT_MIN = 12'h08C;
  localparam bpf_addr_t REG_TAU_PI0_PT = 12'h090;
  localparam bpf_addr_t REG_TAU_ISO = 12'h094;
  localparam bpf_addr_t REG_RES_THR = 12'h100;
  localparam bpf_addr_t REG_PU_MEDIAN_END = 12'h060;
  localparam bpf_addr_t REG_PU_INVRMS_END = 12'h080;
  localparam bpf_addr_t REG_RES_THR_END = 12'h200;

  // Core-domain registers, from CORE_BASE up
  localparam bpf_addr_t CORE_BASE = 12'h400;
  localparam bpf_addr_t REG_CORE_STATUS = 12'h400;
  localparam bpf_addr_t REG_LINK_STATE = 12'h404;
  localparam bpf_addr_t REG_LINK_COUNT = 12'h500;
  localparam bpf_addr_t REG_REGION_COUNT = 12'h600;
  localparam bpf_addr_t REG_ECC_COUNT = 12'h720;
  localparam bpf_addr_t REG_TB_COUNT = 12'h740;
  localparam bpf_addr_t REG_JET_OVERFLOW = 12'h750;
  localparam bpf_addr_t REG_TAU_OVERFLOW = 12'h754;
  localparam bpf_addr_t REG_LINK_COUNT_END = 12'h600;
  localparam bpf_addr_t REG_REGION_COUNT_END = 12'h720;
  localparam bpf_addr_t REG_ECC_COUNT_END = 12'h738;
  localparam bpf_addr_t REG_TB_COUNT_END = 12'h750;

  localparam logic [31:0] ID_VALUE = 32'h42504601;

  // CTRL, STATUS and CORE_STATUS bits
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_RESYNC = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned STATUS_COMMIT_PENDING = 0;
  localparam int unsigned STATUS_ABORT_CORE = 1;
  localparam int unsigned STATUS_CONFIG_LOST = 2;
  localparam int unsigned CORE_STATUS_EPOCH = 0;
  localparam int unsigned CORE_STATUS_RUNNING = 1;
  localparam int unsigned CORE_STATUS_RESYNC = 2;
  localparam int unsigned CORE_STATUS_ABORT_APB = 3;

  // Request bits of a CTRL write, in the order of the register
  typedef struct packed {
    logic clear;
    logic resync;
    logic commit;
  } bpf_ctrl_req_t;

  // Counter groups
  localparam int unsigned LINK_COUNTERS = 4;
  localparam int unsigned LINK_COUNT_CRC = 0;
  localparam int unsigned LINK_COUNT_ID = 1;
  localparam int unsigned LINK_COUNT_MISSING = 2;
  localparam int unsigned LINK_COUNT_LOCK_LOST = 3;

  localparam int unsigned ECC_COUNTERS = 6;
  localparam int unsigned ECC_EB_CORRECTED = 0;
  localparam int unsigned ECC_EB_UNCORRECTABLE = 1;
  localparam int unsigned ECC_CB_CORRECTED = 2;
  localparam int unsigned ECC_CB_UNCORRECTABLE = 3;
  localparam int unsigned ECC_OB_CORRECTED = 4;
  localparam int unsigned ECC_OB_UNCORRECTABLE = 5;

  localparam int unsigned TB_COUNTERS = 4;
  localparam int unsigned TB_SKIPPED = 0;
  localparam int unsigned TB_RESYNCS = 1;
  localparam int unsigned TB_BC0_ERRORS = 2;
  localparam int unsigned TB_EVENTS = 3;

  // Core registers that exist, for every link 0 to 15 and region 0 to 8 in both builds, by
  // word-aligned address
  function automatic logic core_mapped(bpf_addr_t word);
    return (word == REG_CORE_STATUS) || (word == REG_LINK_STATE) ||
        (word >= REG_LINK_COUNT && word < REG_LINK_COUNT_END) ||
        (word >= REG_REGION_COUNT && word < REG_REGION_COUNT_END) ||
        (word >= REG_ECC_COUNT && word < REG_ECC_COUNT_END) ||
        (word >= REG_TB_COUNT && word < REG_TB_COUNT_END) || (word == REG_JET_OVERFLOW) ||
        (word == REG_TAU_OVERFLOW);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
