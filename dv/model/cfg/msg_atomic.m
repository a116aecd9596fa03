-- Message model: three L1 agents with atomics and the I/O agent on one line, one request each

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
  POOL: 1;
  ENTRIES: 8;
  CORE_WAIT: 3;
  IO_MAX: 1;
  IO_AGENT: true;
  CORE_OPS: 1;
  IO_OPS: 1;
  STASH: false;

  -- two operand slots instead of eight, so that the third atomic waits for one
  ATOMICS: true;
  AT_SLOTS: 2;
  AT_BAD: true;
  AT_REDO: false;
