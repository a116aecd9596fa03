-- Message model: two L1 agents with atomics on one line, and a clean line read with a double-bit error

const
  CORES: 2;
  LINES: 1;
  WAYS: 1;
  REQ_DEPTH: 8;
  WB_DEPTH: 4;
  RSPUP_DEPTH: 4;
  FWD_DEPTH: 2;
  RSPDN_DEPTH: 2;
  RESERVED: 2;
  POOL: 1;
  ENTRIES: 8;
  CORE_WAIT: 3;
  IO_MAX: 1;
  IO_AGENT: false;
  CORE_OPS: 2;
  IO_OPS: 0;
  STASH: false;

  -- one operand slot, and the unlist and second decision after a double-bit error
  ATOMICS: true;
  AT_SLOTS: 1;
  AT_BAD: false;
  AT_REDO: true;
