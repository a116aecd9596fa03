-- Message model: two L1 agents, two lines in a one-way set, two requests each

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
  POOL: 2;
  ENTRIES: 8;
  CORE_WAIT: 3;
  IO_MAX: 1;
  IO_AGENT: false;
  CORE_OPS: 2;
  IO_OPS: 0;
  STASH: false;

  -- no atomics
  ATOMICS: false;
  AT_SLOTS: 1;
  AT_BAD: false;
  AT_REDO: false;
