-- Bank pipeline, one set, drained to an empty tracker

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;
  QDEPTH: 3;

  -- no resource waits and no pauses, to leave time for the drain check
  RESOURCE_WAITS: false;
  ISSUE_PAUSE: false;

  -- every entry also frees, once new work stops
  DRAIN: true;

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
