// Resource returns to the arbiter

interface hgm_free_if;
  import hgm_pkg::*;

  // Return buffer: one R beat landed (dead beats included)
  logic beat_valid;
  logic [QUEUE_W-1:0] beat_queue;

  // Return buffer: ring head passed one slot
  logic slot_valid;
  logic [QUEUE_W-1:0] slot_queue;

  // Return buffer: the last beat of a burst landed and its gather ID is free again
  logic tag_valid;
  logic [TAG_W-1:0] tag;

  // Output writer: row slice finished with its accumulator block
  logic acc_valid;
  logic [ACC_W-1:0] acc_base;
  logic [ACC_CLASS_W-1:0] acc_class;

  modport ret(output beat_valid, beat_queue, slot_valid, slot_queue, tag_valid, tag);
  modport pool(input tag_valid, tag);
  modport out(output acc_valid, acc_base, acc_class);
  modport arb(
      input beat_valid, beat_queue, slot_valid, slot_queue, tag_valid,
      input acc_valid, acc_base, acc_class
  );
endinterface
