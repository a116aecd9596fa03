-- Bank pipeline, one set with a locked way, Loads

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;
  QDEPTH: 3;

  -- no resource waits and no pauses, to leave time for the Loads
  RESOURCE_WAITS: false;
  ISSUE_PAUSE: false;

  -- every entry also frees, once new work stops
  DRAIN: false;

  -- reads, no Evicts
  EVICTS: false;

  -- two Loads, enough for a displacement, into the way locked from reset
  LOAD_LIMIT: 2;
  LOCKED_WAYS: 1;
