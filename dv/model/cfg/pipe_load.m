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

  -- A hand path needs a decided entry on a victim line, which takes a third Load here,
  -- so the hand covers are left to pipe_bank and pipe_drain.
  HAND_PATHS: false;

  -- steals of a queued head and of a head loaded in its steal cycle
  STEAL_PATHS: true;

  -- no atomics and no data array
  ATOMICS: false;
  DQ_DEPTH: 1;
