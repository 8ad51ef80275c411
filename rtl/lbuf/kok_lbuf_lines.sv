// Line tags, touch state, pins, victim choice and line data of the line buffer.
module kok_lbuf_lines
  import kok_pkg::*;
#(
    localparam int unsigned IDX_W = $clog2(BUFFER_LINES)
) (
    input logic clk,
    input logic rst,

    // LOAD LOOKUP
    input  logic                   load_valid,         // indexed request in the lookup stage
    input  logic [LINE_ADDR_W-1:0] load_line,
    input  logic [ LINE_WORDS-1:0] load_touch,
    output logic                   load_hit,
    output logic [      IDX_W-1:0] load_idx,
    output logic [ LINE_WORDS-1:0] load_touch_new,
    output logic                   load_temporal_new,
    input  logic                   load_take,          // hit enters the read stage

    // STORE LOOKUP
    input  logic                   store_valid,
    input  logic [LINE_ADDR_W-1:0] store_line,
    input  logic [ LINE_WORDS-1:0] store_touch,
    output logic                   store_hit,
    output logic [      IDX_W-1:0] store_idx,
    output logic [ LINE_WORDS-1:0] store_touch_new,
    output logic                   store_temporal_new,
    input  logic                   store_take,          // hit enters the update stage

    // AGING
    input logic age_step,  // miss of a recently evicted line

    // PIN RELEASE
    input logic             fetch_valid,  // store reading its line, still pinned
    input logic [IDX_W-1:0] fetch_idx,
    input logic             read_done,
    input logic [IDX_W-1:0] read_idx,
    input logic             update_done,
    input logic [IDX_W-1:0] update_idx,

    // FILL
    input  logic [LINE_ADDR_W-1:0] fill_line,
    input  logic [ LINE_WORDS-1:0] fill_touch,
    input  logic                   fill_temporal,
    input  logic                   fill_fresh,
    output logic                   fill_present,   // line already held
    output logic                   victim_ok,
    output logic                   victim_none,    // every line pinned or being dropped
    output logic [      IDX_W-1:0] victim_idx,
    input  logic                   fill_take,
    output logic                   evict_valid,
    output logic [LINE_ADDR_W-1:0] evict_line,
    output logic [ LINE_WORDS-1:0] evict_touch,
    output logic                   evict_temporal,

    // INVALIDATE AND DROP
    input  logic                   inval_valid,
    input  logic                   inval_all,
    input  logic [LINE_ADDR_W-1:0] inval_line,
    input  logic                   drop_block,
    output logic                   drop_valid,
    output logic [LINE_ADDR_W-1:0] drop_line,
    output logic [ LINE_WORDS-1:0] drop_touch,
    output logic                   drop_temporal,
    output logic                   drop_pending     // registered, a doomed line waits to drop
);

  localparam int unsigned PIN_W = 2;  // one read and one store update at most
  localparam int unsigned OFFERED = 2;  // first and second choice
  localparam int unsigned RANKS = OFFERED + 1;
  // Nontemporal lines kept for new fills. One less than a quarter, because a
  // pool as large as the room beside a three-quarter hot table makes every
  // refill of a hot line evict another.
  localparam int unsigned POOL_MIN = BUFFER_LINES / 4 - 1;
  localparam int unsigned AGE_MISSES = 2 * BUFFER_LINES;  // aging steps without a hit
  localparam int unsigned AGE_W = $clog2(AGE_MISSES + 1);

  typedef logic [BUFFER_LINES-1:0] mask_t;

  // LINE STATE
  logic [BUFFER_LINES-1:0] valid;
  logic [BUFFER_LINES-1:0] doomed;  // invalidated, dropped once unpinned
  logic [BUFFER_LINES-1:0] temporal;
  logic [BUFFER_LINES-1:0] fresh;  // allocated with no record in the detection table
  logic [LINE_ADDR_W-1:0] tag[BUFFER_LINES];
  logic [LINE_WORDS-1:0] touch[BUFFER_LINES];
  logic [PIN_W-1:0] pin[BUFFER_LINES];
  logic [AGE_W-1:0] age[BUFFER_LINES];
  mask_t unpinned;

  // victim picks from the previous cycle
  mask_t first_q;
  mask_t second_q;

  function automatic logic [IDX_W-1:0] encode(mask_t onehot);
    logic [IDX_W-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      if (onehot[i]) idx = idx | IDX_W'(i);
    end
    return idx;
  endfunction

  // Each bit checks every lower bit through its own OR tree. A borrow
  // chain (mask & -mask) would put a ripple through the whole mask.
  function automatic mask_t lowest(mask_t mask);
    mask_t first;
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      first[i] = mask[i] && ((mask & ((mask_t'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  function automatic mask_t decode(logic [IDX_W-1:0] idx);
    return mask_t'(1) << idx;
  endfunction

  // LOOKUPS
  mask_t load_match;
  mask_t store_match;
  mask_t fill_match;
  mask_t inval_match;

  always_comb begin
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      unpinned[i]    = (pin[i] == '0);
      load_match[i]  = valid[i] && !doomed[i] && (tag[i] == load_line);
      store_match[i] = valid[i] && !doomed[i] && (tag[i] == store_line);
      fill_match[i]  = valid[i] && (tag[i] == fill_line);
      inval_match[i] = valid[i] && (inval_all || (tag[i] == inval_line));
    end
  end

  assign load_hit = |load_match;
  assign load_idx = encode(load_match);
  assign load_touch_new = touch[load_idx] | load_touch;
  assign load_temporal_new = temporal[load_idx] || fresh[load_idx]
      || ((touch[load_idx] & load_touch) != '0);
  assign store_hit = |store_match;
  assign store_idx = encode(store_match);
  assign store_touch_new = touch[store_idx] | store_touch;
  assign store_temporal_new = temporal[store_idx] || fresh[store_idx]
      || ((touch[store_idx] & store_touch) != '0);
  assign fill_present = |fill_match;

  // VICTIM PRESELECTION
  // Candidates are ranked from registered state, which does not show the
  // install of this cycle yet. The fill takes at most one of the two lines
  // offered now, so the next pair is the first two of the three best
  // candidates other than that line, and back-to-back fills never wait.
  //
  // Temporal lines rank first while fewer than POOL_MIN lines are
  // nontemporal. Otherwise a buffer of stale temporal lines leaves new lines
  // so few places that each is replaced before its second access.
  typedef enum logic [1:0] {
    RANK_INVALID,
    RANK_NONTEMPORAL,
    RANK_TEMPORAL
  } rank_class_e;

  typedef logic [1:0] count_t;  // saturates at RANKS

  logic [BUFFER_LINES-1:0][BUFFER_LINES-1:0] older;
  rank_class_e rank_class[BUFFER_LINES];
  logic [BUFFER_LINES-1:0][BUFFER_LINES-1:0] ahead;  // ahead[i][j]: j goes before i
  count_t rank[BUFFER_LINES];
  logic [RANKS-1:0][BUFFER_LINES-1:0] ranked;
  logic [OFFERED-1:0] ranked_first;
  logic [OFFERED-1:0] ranked_second;
  logic [OFFERED-1:0] taken;
  logic [RANKS-1:0] ranked_temporal;
  logic first_held_q;  // temporal choice just after a nontemporal install
  logic second_held_q;
  mask_t candidate;
  logic pool_short_q;  // registered to keep the count off the ranking path
  mask_t first_next;
  mask_t second_next;
  logic first_ok;

  function automatic count_t add_saturated(count_t a, count_t b);
    logic [2:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > 3'(RANKS)) ? count_t'(RANKS) : count_t'(sum);
  endfunction

  // Candidates ahead of a line are counted in a balanced tree, so the
  // ranking is as deep as one adder level per doubling of the lines.
  function automatic count_t count_ahead(mask_t bits);
    count_t level[BUFFER_LINES];
    for (int unsigned i = 0; i < BUFFER_LINES; i++) level[i] = count_t'(bits[i]);
    for (int unsigned width = BUFFER_LINES; width > 1; width = width >> 1) begin
      for (int unsigned i = 0; i < (width >> 1); i++) begin
        level[i] = add_saturated(level[2*i], level[2*i+1]);
      end
    end
    return level[0];
  endfunction

  function automatic logic class_ahead(rank_class_e a, rank_class_e b, logic pool_short);
    if (a == RANK_INVALID || b == RANK_INVALID) return a == RANK_INVALID;
    return pool_short ? a == RANK_TEMPORAL : a == RANK_NONTEMPORAL;
  endfunction

  assign candidate = ~doomed & unpinned;

  always_ff @(posedge clk) begin
    if (rst) pool_short_q <= 1'b0;
    else pool_short_q <= $countones(valid & ~temporal & ~doomed) < POOL_MIN;
  end

  always_comb begin
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      if (!valid[i]) rank_class[i] = RANK_INVALID;
      else if (temporal[i]) rank_class[i] = RANK_TEMPORAL;
      else rank_class[i] = RANK_NONTEMPORAL;
    end

    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      for (int unsigned j = 0; j < BUFFER_LINES; j++) begin
        if (j == i || !candidate[j]) ahead[i][j] = 1'b0;
        else if (rank_class[j] != rank_class[i])
          ahead[i][j] = class_ahead(rank_class[j], rank_class[i], pool_short_q);
        else if (!valid[i]) ahead[i][j] = (j < i);
        else ahead[i][j] = older[j][i];
      end
    end

    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      rank[i] = count_ahead(ahead[i]);
      for (int unsigned r = 0; r < RANKS; r++)
      ranked[r][i] = candidate[i] && rank[i] == count_t'(r);
    end
  end

  // The match against the offered pair is formed early, and only the late
  // fill decision selects between the results.
  always_comb begin
    for (int unsigned r = 0; r < OFFERED; r++) begin
      ranked_first[r]  = (ranked[r] & first_q) != '0;
      ranked_second[r] = (ranked[r] & second_q) != '0;
    end
    for (int unsigned r = 0; r < RANKS; r++) begin
      ranked_temporal[r] = (ranked[r] & valid & temporal) != '0;
    end
  end

  assign taken = !fill_take ? '0 : first_ok ? ranked_first : ranked_second;
  assign first_next = taken[0] ? ranked[1] : ranked[0];
  assign second_next = (taken[0] || taken[1]) ? ranked[2] : ranked[1];

  // The ranking shows a nontemporal line taken now as still free, so it may
  // offer a temporal line next although the line just installed is
  // nontemporal. Such a temporal choice is held for that one cycle, and the
  // fill waits instead of evicting a line that is in use.
  logic took_nontemporal;

  assign took_nontemporal = !pool_short_q
      && ((taken[0] && !ranked_temporal[0]) || (taken[1] && !ranked_temporal[1]));

  always_ff @(posedge clk) begin
    if (rst) begin
      first_q       <= '0;
      second_q      <= '0;
      first_held_q  <= 1'b0;
      second_held_q <= 1'b0;
    end else begin
      first_q <= first_next;
      second_q <= second_next;
      first_held_q <= took_nontemporal && (taken[0] ? ranked_temporal[1] : ranked_temporal[0]);
      second_held_q <= took_nontemporal
          && ((taken[0] || taken[1]) ? ranked_temporal[2] : ranked_temporal[1]);
    end
  end

  // VICTIM CHECK
  mask_t busy;
  logic  second_ok;

  // The lookup and store registers keep their last address while empty, and
  // a line installed since can match it. Only a request that is present makes
  // its line busy, or a fill could wait for a victim that never frees.
  always_comb begin
    busy = '0;
    if (load_valid && load_hit) busy = busy | load_match;
    if (store_valid && store_hit) busy = busy | store_match;
    if (read_done) busy = busy | decode(read_idx);
    if (fetch_valid) busy = busy | decode(fetch_idx);
  end

  assign first_ok = (first_q != '0) && !first_held_q && ((first_q & busy) == '0);
  assign second_ok = (second_q != '0) && !second_held_q && ((second_q & busy) == '0);
  assign victim_ok = first_ok || second_ok;
  assign victim_none = (first_q == '0);
  assign victim_idx = first_ok ? encode(first_q) : encode(second_q);

  assign evict_valid = fill_take && valid[victim_idx];
  assign evict_line = tag[victim_idx];
  assign evict_touch = touch[victim_idx];
  assign evict_temporal = temporal[victim_idx];

  // DROP
  mask_t drop_ready;
  logic [IDX_W-1:0] drop_idx;

  assign drop_ready = lowest(valid & doomed & unpinned);
  assign drop_idx = encode(drop_ready);
  assign drop_valid = (drop_ready != '0) && !drop_block;
  assign drop_line = tag[drop_idx];
  assign drop_touch = touch[drop_idx];
  assign drop_temporal = temporal[drop_idx];

  // A kill of a held line counts from its request, so the flag rises in the
  // cycle the line is marked and has no gap after a write acknowledgement.
  always_ff @(posedge clk) begin
    if (rst) drop_pending <= 1'b0;
    else drop_pending <= |(valid & doomed) || (inval_valid && |inval_match);
  end

  // STATE UPDATE
  // A line loses its temporal bit after AGE_MISSES misses of recently
  // evicted lines without a hit of its own, so an old hot table cannot keep
  // the buffer from a new one. Lines that are never asked for again, such as
  // a sparse gather, do not age the buffer however many of them allocate.
  mask_t hit_now;
  mask_t aged;

  always_comb begin
    for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
      hit_now[i] = (load_take && load_idx == IDX_W'(i)) || (store_take && store_idx == IDX_W'(i));
      aged[i] = age_step && !hit_now[i] && age[i] == AGE_W'(AGE_MISSES - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      valid    <= '0;
      doomed   <= '0;
      temporal <= '0;
      fresh    <= '0;
      for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
        pin[i]   <= '0;
        touch[i] <= '0;
        age[i]   <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < BUFFER_LINES; i++) begin
        pin[i] <= pin[i]
            + PIN_W'(load_take && load_idx == IDX_W'(i))
            + PIN_W'(store_take && store_idx == IDX_W'(i))
            - PIN_W'(read_done && read_idx == IDX_W'(i))
            - PIN_W'(update_done && update_idx == IDX_W'(i));
        if (hit_now[i]) age[i] <= '0;
        else if (age_step && age[i] != AGE_W'(AGE_MISSES)) age[i] <= age[i] + 1'b1;
      end

      temporal <= temporal & ~aged;

      if (load_take) begin
        touch[load_idx]    <= load_touch_new;
        temporal[load_idx] <= load_temporal_new;
      end

      if (store_take) begin
        touch[store_idx]    <= store_touch_new;
        temporal[store_idx] <= store_temporal_new;
      end

      if (inval_valid) doomed <= doomed | inval_match;

      if (drop_valid) begin
        valid[drop_idx]  <= 1'b0;
        doomed[drop_idx] <= 1'b0;
      end

      if (fill_take) begin
        valid[victim_idx]    <= 1'b1;
        doomed[victim_idx]   <= 1'b0;
        touch[victim_idx]    <= fill_touch;
        temporal[victim_idx] <= fill_temporal;
        fresh[victim_idx]    <= fill_fresh;
        age[victim_idx]      <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) tag[victim_idx] <= fill_line;
  end

  // RECENCY
  kok_lbuf_age #(
      .ENTRIES(BUFFER_LINES),
      .TOUCHES(3)
  ) u_age (
      .clk        (clk),
      .rst        (rst),
      .touch_valid({fill_take, store_take, load_take}),
      .touch_idx  ({victim_idx, store_idx, load_idx}),
      .older      (older)
  );

endmodule
