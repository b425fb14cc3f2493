// LEVEL TABLE MODEL
class kd_level_model;
  int nlink;
  longint unsigned demand[];
  longint unsigned weight[];
  longint unsigned base[];
  bit served[];
  int members[$];  // live links, rebuilt after a write
  bit members_stale;

  function new(int size = `KD_NLINK);
    nlink  = size;
    demand = new[size];
    weight = new[size];
    base   = new[size];
    served = new[size];
    reset();
  endfunction

  function void reset();
    foreach (demand[i]) begin
      demand[i] = 0;
      weight[i] = 0;
      base[i]   = 0;
      served[i] = 0;
    end
    members_stale = 1;
  endfunction

  // TABLE UPDATES
  // A zero weight writes a zero entry whatever demand and base say.
  function void write(int link, longint unsigned d, longint unsigned w, longint unsigned b);
    weight[link] = w;
    demand[link] = (w != 0) ? d : 0;
    base[link] = (w != 0) ? b : 0;
    members_stale = 1;
  endfunction

  function void new_cycle();
    foreach (served[i]) served[i] = 0;
  endfunction

  function void serve(int link);
    served[link] = 1;
  endfunction

  // TOTALS
  function bit live(int link);
    return weight[link] != 0;
  endfunction

  function int live_count();
    int count = 0;
    foreach (weight[i]) if (weight[i] != 0) count++;
    return count;
  endfunction

  function longint unsigned base_sum();
    longint unsigned sum = 0;
    foreach (base[i]) sum += base[i];
    return sum;
  endfunction

  function longint unsigned demand_sum();
    longint unsigned sum = 0;
    foreach (demand[i]) sum += demand[i];
    return sum;
  endfunction

  function longint unsigned excess(longint unsigned budget);
    longint unsigned bases = base_sum();
    return (budget > bases) ? budget - bases : 0;
  endfunction

  // Water below level code lvl in units of 2^-16 TQ. A product is below 2^48
  // and a clipped term below 2^40, so 64 bits hold every sum.
  function longint unsigned used(longint unsigned lvl);
    longint unsigned sum = 0;
    if (members_stale) begin
      members.delete();
      foreach (weight[i]) if (weight[i] != 0) members.push_back(i);
      members_stale = 0;
    end
    foreach (members[k]) begin
      longint unsigned full = demand[members[k]] << `KD_FRAC_W;
      longint unsigned wet = weight[members[k]] * lvl;
      sum += (wet < full) ? wet : full;
    end
    return sum;
  endfunction

  // RESULTS
  // Binary search over the level code. Level 0 always fits. When the demands
  // do not fit, the top code does not fit either, because every live weight
  // is at least 1 and every demand times 2^16 is below 2^40.
  function longint unsigned level(longint unsigned budget);
    longint unsigned room = excess(budget);
    longint unsigned limit = room << `KD_FRAC_W;
    longint unsigned low = 0;
    longint unsigned high = 64'(`KD_LEVEL_INF);
    if (demand_sum() <= room) return 64'(`KD_LEVEL_INF);
    while (high - low > 1) begin
      longint unsigned middle = low + ((high - low) >> 1);
      if (used(middle) <= limit) low = middle;
      else high = middle;
    end
    return low;
  endfunction

  function longint unsigned reserve(int link);
    longint unsigned sum = 0;
    foreach (base[i]) if (i != link && weight[i] != 0 && !served[i]) sum += base[i];
    return sum;
  endfunction
endclass
