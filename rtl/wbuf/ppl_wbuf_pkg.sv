package ppl_wbuf_pkg;

  import ppl_pkg::*;

  // widths fixed for every configuration
  localparam int unsigned STRIPE_W = 9;
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned COUNT_W = UNIT_W + 1;
  localparam int unsigned PIN_W = 8;
  localparam int unsigned STREAMS = 2 ** STREAM_W;
  localparam int unsigned STRIPE_UNIT_W = STRIPE_W + UNIT_W;

  typedef logic [STRIPE_W-1:0] stripe_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [COUNT_W-1:0] unit_count_t;
  typedef logic [STREAM_W-1:0] stream_t;

  // half of a slot's control word, written by one lane only
  typedef struct packed {
    logic superseded;
    logic done;
    logic [PIN_W-1:0] pins;
  } ctrl_half_t;

  // closed or placed stripe
  typedef struct packed {
    stripe_t stripe;
    queue_t origin;
    stream_t stream;
    unit_count_t count;
    logic [SB_W-1:0] sb;
    logic [PAGE_W-1:0] page;
    logic [DIE_W-1:0] die;
    logic slc;
    logic retry;
  } stripe_job_t;

  // unit of a stripe, with a gc unit's gc slot in the slot field
  typedef struct packed {
    slot_t slot;
    lpa_t  lpa;
  } unit_fetch_t;

  // stripe numbers
  function automatic int unsigned stripe_count(int unsigned slots, int unsigned gc_slots,
                                               int unsigned host_streams);
    return (slots + gc_slots) / UNITS_PER_PAGE + host_streams + 2;
  endfunction

  // words per RAM row: as many as fit in the 64 bits of a macro, while two rows at least remain
  function automatic int unsigned ram_lanes(int unsigned words, int unsigned width);
    int unsigned lanes;
    lanes = 1;
    for (int step = 0; step < 6; step++) begin
      if ((2 * lanes * width <= 64) && (words % (2 * lanes) == 0) && (words / (2 * lanes) >= 2))
      begin
        lanes = 2 * lanes;
      end
    end
    return lanes;
  endfunction

  // queue numbers: host streams, then the dump queue, then gc stripes
  function automatic queue_t queue_of_stream(stream_t stream, queue_t dump_queue);
    return (stream == STREAM_DUMP) ? dump_queue : queue_t'(stream);
  endfunction

  function automatic stream_t stream_of_queue(queue_t queue, queue_t dump_queue);
    return (queue == dump_queue) ? STREAM_DUMP : stream_t'(queue);
  endfunction

endpackage
