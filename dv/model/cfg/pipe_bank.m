-- Bank pipeline, one set

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;
  QDEPTH: 3;

  -- replays for a missing response slot, writeback slot or token
  RESOURCE_WAITS: true;

  -- issue held while the data command queue is short of room
  ISSUE_PAUSE: true;

  -- every entry also frees, once new work stops
  DRAIN: false;

  -- Evicts, no Loads and no locked way
  EVICTS: true;
  LOAD_LIMIT: 0;
  LOCKED_WAYS: 0;

  -- hand paths, through decided Evicts
  HAND_PATHS: true;

  -- steals of a queued head and of a head loaded in its steal cycle
  STEAL_PATHS: true;

  -- no atomics and no data array
  ATOMICS: false;
  DQ_DEPTH: 1;
