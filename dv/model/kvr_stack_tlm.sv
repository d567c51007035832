`timescale 1ns / 1ps

package kvr_stack_tlm;

  localparam int TLM_DIES = 8;
  localparam int TLM_PHASES = 32;
  localparam int TLM_CHARGE_ABSENT = 18'h3ffff;
  localparam int DUTY_NOMINAL = 15;  // 0.7 V from 12 V, in 1/256
  localparam int PASS_LIMIT = 3;
  localparam int NATURAL_MARGIN = 6;

  typedef struct {
    int dies;                       // D
    int phases_enum;                // N carried by ENUM
    int phases_start;               // N carried by START, the present count M
    bit ring_closed;                // the token returned to the starter
    int index[TLM_DIES];            // -1 for a die that joins
    int first_phase[TLM_DIES];
    int global_phase[TLM_DIES][4];  // -1 for a local phase that is not live
  } enum_result_t;

  // ENUMERATION
  // The starter takes index 0 and the token travels the ring from it. A die
  // whose RIN is stuck never receives it, so the ring ends at that die and
  // the starter closes it by its ring timeout. Dies without an index below
  // D join. Live phases take global numbers in local order from the die's
  // first phase.
  function automatic enum_result_t predict_enum(
      input int dies, input int starter, input bit [3:0] live_mask[TLM_DIES],
      input bit rin_stuck[TLM_DIES], input bit [3:0] absent_at_charge[TLM_DIES]);
    enum_result_t result;
    int die, count, phase;
    for (int d = 0; d < TLM_DIES; d++) begin
      result.index[d] = -1;
      result.first_phase[d] = 0;
      for (int p = 0; p < 4; p++) result.global_phase[d][p] = -1;
    end

    // token round
    result.index[starter] = 0;
    count = 1;
    die = (starter + 1) % dies;
    result.ring_closed = 1'b0;
    while (1) begin
      if (rin_stuck[die]) break;
      if (die == starter) begin
        result.ring_closed = 1'b1;
        break;
      end
      if (count == TLM_DIES) break;
      result.index[die] = count;
      count++;
      die = (die + 1) % dies;
    end
    result.dies = count;

    // phase numbers
    phase = 0;
    result.phases_start = 0;
    for (int k = 0; k < count; k++)
    for (int d = 0; d < dies; d++)
    if (result.index[d] == k) begin
      result.first_phase[d] = phase;
      for (int p = 0; p < 4; p++)
      if (live_mask[d][p]) begin
        result.global_phase[d][p] = phase;
        phase++;
        if (!absent_at_charge[d][p]) result.phases_start++;
      end
    end
    result.phases_enum = phase;
    return result;
  endfunction

  // SLOT OFFSETS
  // Offset of a slot in 10.8 counts, as the lock unit forms it.
  function automatic longint slot_offset(input int slot, input longint period, input int phases);
    if (phases == 0 || slot >= phases) return 0;
    return slot * (period / phases);
  endfunction

  // Ideal turn-on of a slot after the frame start, in counts.
  function automatic real slot_time(input int slot, input longint period, input int phases);
    return (phases == 0) ? 0.0 : slot * (period / 256.0) / phases;
  endfunction

  // ORDERING
  // The search of the ordering specification on the charge-time table of
  // every global phase. Absent phases get slot -1.
  function automatic longint ripple_cost(input int count, input longint slot_weight[TLM_PHASES],
                                         input int duty);
    longint span, whole, fraction, total, offset, active, slope, value, high, low;
    span = count * duty;
    whole = span >> 8;
    fraction = span & 255;
    total = 0;
    for (int s = 0; s < count; s++) total += slot_weight[s];
    offset = span * total;
    active = 0;
    for (int k = 1; k <= whole; k++) active += slot_weight[count-k];
    value = 0;
    high  = 0;
    low   = 0;
    for (int s = 0; s < count; s++) begin
      active += slot_weight[s];
      slope = ((count * active) << 8) - offset;
      value += slope * fraction;
      if (value > high) high = value;
      if (value < low) low = value;
      active -= slot_weight[(s-whole+count)%count];
      slope = ((count * active) << 8) - offset;
      value += slope * (256 - fraction);
      if (value > high) high = value;
      if (value < low) low = value;
    end
    return high - low;
  endfunction

  function automatic longint order_cost(input int count, input int order[TLM_PHASES],
                                        input longint weight[TLM_PHASES], input int duty);
    longint slot_weight[TLM_PHASES];
    for (int s = 0; s < TLM_PHASES; s++) slot_weight[s] = (s < count) ? weight[order[s]] : 0;
    return ripple_cost(count, slot_weight, duty);
  endfunction

  // Paired order of the sequencer: ranks by time, then global index.
  function automatic void paired_order(input int count, input longint times[TLM_PHASES],
                                       output int order[TLM_PHASES]);
    int rank, pairs;
    pairs = count / 2;
    for (int phase = 0; phase < count; phase++) begin
      rank = 0;
      for (int other = 0; other < count; other++)
      if (times[other] < times[phase] || (times[other] == times[phase] && other < phase)) rank++;
      if (rank % 2) order[rank/2+pairs] = phase;
      else if (rank / 2 == pairs) order[count-1] = phase;
      else order[rank/2] = phase;
    end
  endfunction

  // Zigzag order: the lower half of the ranks up the even slots, the rest down the odd slots.
  function automatic void zigzag_order(input int count, input longint times[TLM_PHASES],
                                       output int order[TLM_PHASES]);
    int rank;
    for (int phase = 0; phase < count; phase++) begin
      rank = 0;
      for (int other = 0; other < count; other++)
      if (times[other] < times[phase] || (times[other] == times[phase] && other < phase)) rank++;
      if (rank < (count + 1) / 2) order[2*rank] = phase;
      else order[2*(count-1-rank)+1] = phase;
    end
  endfunction

  function automatic void search_slots(input int phases, input int charge_table[TLM_PHASES],
                                       input int duty, input bit paired_only,
                                       output int slot[TLM_PHASES]);
    int present[TLM_PHASES];
    longint times[TLM_PHASES];
    longint weight[TLM_PHASES];
    int order[TLM_PHASES];
    int natural[TLM_PHASES];
    int zigzag[TLM_PHASES];
    int count, keep;
    longint shortest, best, trial, natural_cost, zigzag_cost;
    bit swapped;
    count = 0;
    for (int g = 0; g < TLM_PHASES; g++) slot[g] = -1;
    for (int g = 0; g < phases; g++)
    if (charge_table[g] != TLM_CHARGE_ABSENT) begin
      present[count] = g;
      times[count]   = charge_table[g];
      count++;
    end
    if (count == 0) return;

    // weights from the shortest time
    shortest = times[0];
    for (int k = 1; k < count; k++) if (times[k] < shortest) shortest = times[k];
    for (int k = 0; k < count; k++)
    weight[k] = ((shortest * shortest) << 12) / (times[k] * times[k]);

    paired_order(count, times, order);
    if (!paired_only) begin
      best = order_cost(count, order, weight, duty);
      if (count > 1) begin
        zigzag_order(count, times, zigzag);
        zigzag_cost = order_cost(count, zigzag, weight, duty);
        if (zigzag_cost < best) begin
          best = zigzag_cost;
          for (int k = 0; k < count; k++) order[k] = zigzag[k];
        end
      end
      for (int pass = 0; pass < PASS_LIMIT; pass++) begin
        swapped = 1'b0;
        for (int a = 0; a < count - 1; a++)
        for (int b = a + 1; b < count; b++) begin
          keep = order[a];
          order[a] = order[b];
          order[b] = keep;
          trial = order_cost(count, order, weight, duty);
          if (trial < best) begin
            best = trial;
            swapped = 1'b1;
          end else begin
            order[b] = order[a];
            order[a] = keep;
          end
        end
        if (!swapped) break;
      end

      // natural order kept unless beaten by its margin
      for (int k = 0; k < count; k++) natural[k] = k;
      natural_cost = order_cost(count, natural, weight, duty);
      if (natural_cost - (natural_cost >>> NATURAL_MARGIN) <= best)
        for (int k = 0; k < count; k++) order[k] = k;
    end
    for (int s = 0; s < count; s++) slot[present[order[s]]] = s;
  endfunction

  // CONFIGURATION IN FORCE
  // The slots of a configuration from the charge-time table. A phase is
  // present when its time is not the absent code and its owner is a member.
  // With A from 1 to L - 1 the L - A present phases first in the shed order
  // (highest local index, then the leader, then the highest die index) are
  // shed. The search then runs on the phases left. Returns their count.
  function automatic int predict_config(input int table_size, input int times[TLM_PHASES],
                                        input int owners[TLM_PHASES], input bit [7:0] members,
                                        input int active, input int leader,
                                        output int slot[TLM_PHASES]);
    int local_index[TLM_PHASES];
    int rank[TLM_PHASES];
    int used[TLM_PHASES];
    int seen[TLM_DIES];
    int live, ahead, count;
    for (int d = 0; d < TLM_DIES; d++) seen[d] = 0;
    live = 0;
    for (int g = 0; g < TLM_PHASES; g++) begin
      used[g] = TLM_CHARGE_ABSENT;
      local_index[g] = -1;
      if (g < table_size && times[g] != TLM_CHARGE_ABSENT && owners[g] >= 0 &&
          owners[g] < TLM_DIES && members[owners[g]]) begin
        local_index[g] = seen[owners[g]];
        seen[owners[g]]++;
        rank[g] = local_index[g] * 16 + ((owners[g] == leader) ? 15 : owners[g]);
        used[g] = times[g];
        live++;
      end
    end

    // shed phases
    if (active > 0 && active < live)
      for (int g = 0; g < TLM_PHASES; g++)
        if (local_index[g] >= 0) begin
          ahead = 0;
          for (int h = 0; h < TLM_PHASES; h++) if (local_index[h] >= 0 && rank[h] > rank[g]) ahead++;
          if (ahead < live - active) used[g] = TLM_CHARGE_ABSENT;
        end

    search_slots(table_size, used, DUTY_NOMINAL, 1'b0, slot);
    count = 0;
    for (int g = 0; g < TLM_PHASES; g++) if (slot[g] >= 0) count++;
    return count;
  endfunction

endpackage
