
-- The head always moves on, and every abort ends
liveness "head moves"
  env.slot_used = 0 | hw.rd_valid;

liveness "abort ends"
  !env.abort;
