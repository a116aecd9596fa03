-- Message model: two L1 agents and the I/O agent with stash writes, two lines in a one-way set, one request each

const
  CORES: 2;
  LINES: 2;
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
  IO_AGENT: true;
  CORE_OPS: 1;
  IO_OPS: 1;
  STASH: true;

  -- no atomics
  ATOMICS: false;
  AT_SLOTS: 1;
  AT_BAD: false;
  AT_REDO: false;
