package smg_sys_pkg;

  import smg_pkg::*;

  localparam int unsigned IRQ_SRC_W = $clog2(IRQ_NUM);
  localparam int unsigned IRQ_PRIO_W = $clog2(IRQ_LEVELS);
  localparam int unsigned IRQ_PRIO_FIELD = 4;
  localparam int unsigned IRQ_PRIO_PER_REG = XLEN / IRQ_PRIO_FIELD;

  // debug register fields
  localparam int unsigned DCTRL_HALT = 0;
  localparam int unsigned DCTRL_RESUME = 1;
  localparam int unsigned DCTRL_STEP = 2;
  localparam int unsigned DCTRL_HALT_ON_RESET = 3;
  localparam int unsigned DSTATUS_IN_RESET = 8;
  localparam int unsigned DSTATUS_IDLE = 9;
  localparam int unsigned WPCTRL_FIELD = 4;
  localparam logic [APB_AW-1:0] DBG_PERF_LAST = DBG_PERF0 + APB_AW'(4 * (PERF_NUM - 1));

  // DCCTL fields
  localparam int unsigned DCCTL_EN = 0;
  localparam int unsigned DCCTL_INV = 1;

  // debug port transfer state
  typedef enum logic [2:0] {
    DBG_ST_IDLE,
    DBG_ST_RESP,
    DBG_ST_REG,
    DBG_ST_REG_DATA,
    DBG_ST_MEM,
    DBG_ST_MEM_RSP,
    DBG_ST_TCM,
    DBG_ST_TCM_RSP
  } dbg_state_e;

  // counter slots, in APB order
  typedef enum logic [3:0] {
    PERF_CYCLE_LO,
    PERF_CYCLE_HI,
    PERF_LINES,
    PERF_INSTRS,
    PERF_STALL_IL,
    PERF_STALL_WAIT,
    PERF_STALL_FRZ,
    PERF_BANK_DMA,
    PERF_MISPRED,
    PERF_FMA_OPS,
    PERF_MAC_OPS,
    PERF_HFMA_OPS,
    PERF_DC_REFILL
  } perf_slot_e;

  // the debug port shows the first PERF_NUM counters, DC_REFILL is reached by MFS and MTS only
  localparam int unsigned PERF_SLOTS = PERF_NUM + 1;

endpackage
