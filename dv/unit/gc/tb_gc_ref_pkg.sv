package tb_gc_ref_pkg;
  import ppl_pkg::*;

  typedef struct {
    int state;
    bit slc;
    bit [MAX_DIES-1:0] bad;
    longint valid;
    int erase;
    bit [31:0] close_seq;
  } sb_model_t;

  typedef struct {
    int dies;
    int tlc_pages;
    int slc_pages;
  } geometry_t;

  function automatic longint capacity(sb_model_t entry, geometry_t geo);
    int good;
    good = 0;
    for (int d = 0; d < geo.dies; d++) begin
      if (!entry.bad[d]) good++;
    end
    return longint'(good) * (entry.slc ? geo.slc_pages : geo.tlc_pages) * UNITS_PER_PAGE;
  endfunction

  // a full superblock is never a victim, since relocating it frees nothing
  function automatic bit eligible(sb_model_t entry, geometry_t geo, bit excluded);
    return entry.state == int'(SBS_CLOSED) && entry.valid > 0 && entry.valid < capacity(entry, geo) && !excluded;
  endfunction

  // Cost-benefit score age x (1 - u) / 2u with u = valid / capacity, kept as the
  // fraction age x (capacity - valid) over 2 x valid and compared exactly.
  function automatic bit [127:0] score_numerator(sb_model_t entry, geometry_t geo,
                                                 bit [31:0] seq_now);
    bit [31:0] age;
    longint cap;
    age = seq_now - entry.close_seq;
    cap = capacity(entry, geo);
    return 128'(age) * 128'(cap - entry.valid);
  endfunction

  function automatic bit better(bit [127:0] num_a, longint valid_a, bit [127:0] num_b,
                                longint valid_b);
    return num_a * 128'(valid_b) > num_b * 128'(valid_a);
  endfunction

  // best victim, or -1; a tie goes to the lower superblock
  function automatic int best_victim(sb_model_t sbs[], geometry_t geo, bit [31:0] seq_now,
                                     bit excluded[]);
    int best;
    bit [127:0] best_num;
    longint best_valid;
    best = -1;
    best_num = '0;
    best_valid = 0;
    foreach (sbs[sb]) begin
      bit [127:0] num;
      if (!eligible(sbs[sb], geo, excluded[sb])) continue;
      num = score_numerator(sbs[sb], geo, seq_now);
      if (best < 0 || better(num, sbs[sb].valid, best_num, best_valid)) begin
        best = sb;
        best_num = num;
        best_valid = sbs[sb].valid;
      end
    end
    return best;
  endfunction

  // a unit read from the victim is checked when its spare area names an LPA in range
  function automatic bit candidate(bit spare_valid, bit erased, bit uncorrectable, longint lpa,
                                   longint lpas);
    return spare_valid && !erased && !uncorrectable && lpa < lpas;
  endfunction

endpackage
