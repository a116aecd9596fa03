-- Bank pipeline, one set with atomics and the data array

const
  LINES: 2;
  WAYS: 1;
  ENTRIES: 3;
  QDEPTH: 3;

  -- no resource waits and no pauses beyond the data command queue's
  RESOURCE_WAITS: false;
  ISSUE_PAUSE: false;

  -- every entry also frees, once new work stops
  DRAIN: false;

  -- reads and atomics, no Evicts, no Loads and no locked way
  EVICTS: false;
  LOAD_LIMIT: 0;
  LOCKED_WAYS: 0;
  HAND_PATHS: false;

  -- Both steal paths need a third line, whose liveness check does not end in five minutes.
  STEAL_PATHS: false;

  -- atomics, with a data command queue of three
  ATOMICS: true;
  DQ_DEPTH: 3;
