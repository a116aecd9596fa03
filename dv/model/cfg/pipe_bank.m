-- Bank pipeline, one set

const
  LINES: 3;
  WAYS: 2;
  ENTRIES: 3;
  QDEPTH: 3;

  -- busy-way mask registered at stage 6, merged with the claim in stage 8
  -- and checked at stage 7, where hits commit and victims are chosen
  MASK_STAGE: 6;
  HIT_STAGE: 7;
  CHECK_AHEAD: true;

  -- set-waits replayed on every way release, not on the level of the mask
  SETWAIT_LEVEL: false;
