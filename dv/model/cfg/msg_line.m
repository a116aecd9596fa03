-- Message model: three L1 agents and the I/O agent on one line

const
  CORES: 3;
  LINES: 1;
  WAYS: 1;
  REQ_DEPTH: 8;
  WB_DEPTH: 4;
  RSPUP_DEPTH: 4;
  FWD_DEPTH: 2;
  RSPDN_DEPTH: 2;
  RESERVED: 2;
  POOL: 2;
  ENTRIES: 8;
  CORE_WAIT: 3;
  IO_MAX: 1;
  IO_AGENT: true;
  CORE_OPS: 0;
  IO_OPS: 0;
  STASH: false;

  -- no atomics
  ATOMICS: false;
  AT_SLOTS: 1;
  AT_BAD: false;
  AT_REDO: false;
