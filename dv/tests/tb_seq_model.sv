package tb_seq_model_pkg;

  localparam int ABSENT = 32'h3ffff;
  localparam int WEIGHT_FRAC = 12;
  localparam int PASS_LIMIT = 3;
  localparam int NATURAL_MARGIN = 6;
  localparam int WALK_LATENCY = 4;

  typedef int phase_array_t[32];

  // RESULT OF ONE SEARCH
  typedef struct {
    phase_array_t order;  // slot to present index
    int candidates;
    int passes;
    bit zigzag;  // descent from the zigzag order
    bit natural;
    longint cost;
    longint natural_cost;
  } search_result_t;

  function automatic phase_array_t weights(input phase_array_t times, input int count);
    phase_array_t result;
    longint shortest;
    longint numerator;
    shortest = times[0];
    for (int k = 1; k < count; k++) if (times[k] < shortest) shortest = times[k];
    numerator = (shortest * shortest) << WEIGHT_FRAC;
    for (int k = 0; k < 32; k++) result[k] = 0;
    for (int k = 0; k < count; k++) begin
      result[k] = int'(numerator / (longint'(times[k]) * longint'(times[k])));
    end
    return result;
  endfunction

  // RIPPLE COST, exact integer edge walk
  function automatic longint cost_int(input phase_array_t slot_weights, input int count,
                                      input int duty);
    longint span;
    longint whole;
    longint fraction;
    longint total;
    longint active;
    longint slope;
    longint value;
    longint high;
    longint low;
    span = count * duty;
    whole = span >> 8;
    fraction = span & 255;
    total = 0;
    for (int k = 0; k < count; k++) total += slot_weights[k];
    active = 0;
    for (int k = 1; k <= whole; k++) active += slot_weights[count-k];
    value = 0;
    high  = 0;
    low   = 0;
    for (int slot = 0; slot < count; slot++) begin
      active += slot_weights[slot];
      slope = ((count * active) << 8) - span * total;
      value += slope * fraction;
      if (value > high) high = value;
      if (value < low) low = value;
      active -= slot_weights[(slot-whole+count)%count];
      slope = ((count * active) << 8) - span * total;
      value += slope * (256 - fraction);
      if (value > high) high = value;
      if (value < low) low = value;
    end
    return high - low;
  endfunction

  function automatic longint order_cost(input phase_array_t order,
                                        input phase_array_t phase_weights, input int count,
                                        input int duty);
    phase_array_t slot_weights;
    for (int k = 0; k < 32; k++) slot_weights[k] = 0;
    for (int s = 0; s < count; s++) slot_weights[s] = phase_weights[order[s]];
    return cost_int(slot_weights, count, duty);
  endfunction

  // PAIRED ORDER, ranks by time and then index
  function automatic phase_array_t paired_order(input phase_array_t times, input int count);
    phase_array_t rank_phase;
    phase_array_t order;
    bit used[32];
    int best;
    int pairs;
    for (int k = 0; k < 32; k++) used[k] = 0;
    for (int r = 0; r < count; r++) begin
      best = -1;
      for (int k = 0; k < count; k++) begin
        if (!used[k] && (best < 0 || times[k] < times[best])) best = k;
      end
      used[best] = 1;
      rank_phase[r] = best;
    end
    pairs = count / 2;
    for (int r = 0; r < count; r++) begin
      if (r % 2 == 1) order[r/2+pairs] = rank_phase[r];
      else if (r / 2 == pairs) order[count-1] = rank_phase[r];
      else order[r/2] = rank_phase[r];
    end
    return order;
  endfunction

  // ZIGZAG ORDER, the lower half of the ranks up the even slots, the rest down the odd slots
  function automatic phase_array_t zigzag_order(input phase_array_t times, input int count);
    phase_array_t paired;
    phase_array_t order;
    int pairs;
    int rank;
    paired = paired_order(times, count);
    pairs = count / 2;
    for (int slot = 0; slot < count; slot++) begin
      if (slot < pairs) rank = 2 * slot;
      else if (slot < 2 * pairs) rank = 2 * (slot - pairs) + 1;
      else rank = count - 1;
      if (rank < (count + 1) / 2) order[2*rank] = paired[slot];
      else order[2*(count-1-rank)+1] = paired[slot];
    end
    return order;
  endfunction

  // SWAP DESCENT, natural order kept unless beaten by its margin
  function automatic search_result_t search(input phase_array_t times, input int count,
                                            input int duty);
    search_result_t result;
    phase_array_t phase_weights;
    phase_array_t order;
    phase_array_t natural;
    longint best;
    longint trial;
    bit swapped;
    int held;
    phase_array_t zigzag;
    longint zigzag_cost;
    phase_weights = weights(times, count);
    for (int k = 0; k < 32; k++) natural[k] = k;
    result.natural_cost = order_cost(natural, phase_weights, count, duty);
    order = paired_order(times, count);
    best = order_cost(order, phase_weights, count, duty);
    result.candidates = 2;
    result.zigzag = 0;
    if (count > 1) begin
      zigzag = zigzag_order(times, count);
      zigzag_cost = order_cost(zigzag, phase_weights, count, duty);
      result.candidates++;
      if (zigzag_cost < best) begin
        order = zigzag;
        best = zigzag_cost;
        result.zigzag = 1;
      end
    end
    result.passes = 0;
    for (int pass = 0; pass < PASS_LIMIT; pass++) begin
      result.passes++;
      swapped = 0;
      for (int first = 0; first < count - 1; first++) begin
        for (int second = first + 1; second < count; second++) begin
          held = order[first];
          order[first] = order[second];
          order[second] = held;
          trial = order_cost(order, phase_weights, count, duty);
          result.candidates++;
          if (trial < best) begin
            best = trial;
            swapped = 1;
          end else begin
            held = order[first];
            order[first] = order[second];
            order[second] = held;
          end
        end
      end
      if (!swapped) break;
    end
    result.natural = result.natural_cost - (result.natural_cost >>> NATURAL_MARGIN) <= best;
    result.order = result.natural ? natural : order;
    result.cost = result.natural ? result.natural_cost : best;
    return result;
  endfunction

  // Cycles of the zigzag build and of the paired build again, each a table walk and a start.
  function automatic int build_cycles(input int entries, input int present,
                                      input search_result_t result);
    if (present < 2) return 0;
    return (result.zigzag ? 1 : 2) * (entries + 1);
  endfunction

  // SLOTS OF A TABLE, -1 for a phase left out
  function automatic phase_array_t search_table(input phase_array_t table_times,
                                                input bit member[32], input int count,
                                                input int duty, output search_result_t result);
    phase_array_t present;
    phase_array_t times;
    phase_array_t slots;
    int present_count;
    present_count = 0;
    for (int g = 0; g < 32; g++) slots[g] = -1;
    for (int g = 0; g < count; g++) begin
      if (table_times[g] != ABSENT && member[g]) begin
        present[present_count] = g;
        times[present_count]   = table_times[g];
        present_count++;
      end
    end
    result.candidates = 0;
    result.passes = 0;
    result.natural = 1;
    if (present_count == 0) return slots;
    result = search(times, present_count, duty);
    for (int s = 0; s < present_count; s++) slots[present[result.order[s]]] = s;
    return slots;
  endfunction

  // ACTIVE SET, 1 for a phase that stays active
  function automatic phase_array_t active_set(input phase_array_t table_times,
                                              input phase_array_t owners, input bit members[8],
                                              input int leader, input int active, input int count);
    phase_array_t local_index;
    phase_array_t kept;
    int seen[8];
    int order[$];
    int live;
    int shed;
    int best;
    int key;
    int best_key;
    for (int die = 0; die < 8; die++) seen[die] = 0;
    for (int g = 0; g < 32; g++) begin
      local_index[g] = -1;
      kept[g] = 0;
    end
    for (int g = 0; g < count; g++) begin
      if (table_times[g] != ABSENT && members[owners[g]]) begin
        local_index[g] = seen[owners[g]];
        seen[owners[g]]++;
      end
    end
    // shed order: highest local index, then the leader, then the highest die
    live = 0;
    for (int g = 0; g < count; g++) live += (local_index[g] >= 0);
    for (int taken = 0; taken < live; taken++) begin
      best = -1;
      best_key = -1;
      for (int g = 0; g < count; g++) begin
        if (local_index[g] < 0 || kept[g]) continue;
        key = local_index[g] * 16 + ((owners[g] == leader) ? 8 : 0) + owners[g];
        if (key > best_key) begin
          best = g;
          best_key = key;
        end
      end
      kept[best] = 1;
      order.push_back(best);
    end
    shed = (active == 0 || active >= live) ? 0 : live - active;
    for (int g = 0; g < 32; g++) kept[g] = 0;
    for (int k = shed; k < live; k++) kept[order[k]] = 1;
    return kept;
  endfunction

  // LOWER MEDIAN of the present charge times
  function automatic int median_time(input phase_array_t table_times, input int count);
    int sorted_times[$];
    for (int g = 0; g < count; g++) if (table_times[g] != ABSENT) sorted_times.push_back(table_times[g]);
    if (sorted_times.size() == 0) return ABSENT;
    sorted_times.sort();
    return sorted_times[(sorted_times.size()-1)/2];
  endfunction

  function automatic int shed_cycles(input int count, input int max_phases);
    return 2 * count + max_phases + 4;
  endfunction

  function automatic int walk_cycles(input int count, input int duty);
    return ((count * duty) >> 8) + 2 * count + WALK_LATENCY;
  endfunction

endpackage
