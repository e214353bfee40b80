class chv_code_gen;
  rand int unsigned n;
  rand int unsigned m;
  rand int unsigned max_weight;
  rand int unsigned max_checks;
  rand int unsigned idle_pct;
  rand int unsigned layer_pct;
  rand int unsigned reuse_pct;

  constraint size_c {
    n inside {[4:96]};
    m inside {[2:48]};
    m <= n;
    max_weight inside {[1:MAX_WEIGHT]};
    max_weight <= LANES;
    max_checks inside {[1:CPW]};
    idle_pct inside {[0:15]};
    layer_pct inside {[10:100]};
    reuse_pct inside {[0:60]};
  }

  constraint shape_c {
    max_weight dist {[1:3] :/ 20, [4:8] :/ 60, [9:MAX_WEIGHT] :/ 20};
  }

  static function int pick(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  // table that obeys the row, bank and layer rules and names every check once
  function chv_code build();
    int order[$];
    int rows_slot[$][$];
    int rows_check[$][$];
    int rows_weight[$][$];
    bit rows_end[$];
    bit in_layer[int];
    int previous_row[$];
    int placed = 0;
    chv_code code;

    for (int c = 0; c < m; c++) order.push_back(c);
    order.shuffle();

    while (placed < m) begin
      int slots[$];
      int checks[$];
      int weights[$];
      bit bank_used[int];
      bit in_row[int];
      int want;

      if (rows_end.size() >= W_MAX - 1) break;

      if (pick(0, 99) < idle_pct) begin
        rows_slot.push_back(slots);
        rows_check.push_back(checks);
        rows_weight.push_back(weights);
        rows_end.push_back(pick(0, 99) < layer_pct);
        if (rows_end[$]) in_layer.delete();
        continue;
      end

      want = pick(1, max_checks);
      for (int d = 0; d < want && placed < m; d++) begin
        int weight = pick(1, max_weight);
        int got = 0;
        if (slots.size() + weight > LANES) weight = LANES - slots.size();
        for (int j = 0; j < weight; j++) begin
          for (int attempt = 0; attempt < 24; attempt++) begin
            int v;
            if (previous_row.size() > 0 && pick(0, 99) < reuse_pct)
              v = previous_row[pick(0, previous_row.size() - 1)];
            else
              v = pick(0, n - 1);
            if (bank_used.exists(v % LANES) || in_layer.exists(v) || in_row.exists(v)) continue;
            bank_used[v % LANES] = 1;
            in_row[v] = 1;
            slots.push_back(v);
            got++;
            break;
          end
        end
        if (got == 0) break;
        checks.push_back(order[placed]);
        weights.push_back(got);
        placed++;
      end

      // a row that could place nothing closes the layer before it
      if (checks.size() == 0) begin
        if (rows_end.size() > 0) rows_end[$] = 1;
        in_layer.delete();
        continue;
      end

      rows_slot.push_back(slots);
      rows_check.push_back(checks);
      rows_weight.push_back(weights);
      foreach (slots[j]) in_layer[slots[j]] = 1;
      rows_end.push_back(pick(0, 99) < layer_pct);
      if (rows_end[$]) in_layer.delete();
      previous_row = slots;
    end

    code = new(n, m, rows_end.size());
    foreach (rows_end[r]) begin
      code.layer_end[r] = rows_end[r];
      for (int d = 0; d < rows_check[r].size(); d++) code.set_desc(r, d, rows_check[r][d], rows_weight[r][d]);
      for (int j = 0; j < rows_slot[r].size(); j++) code.set_slot(r, j, rows_slot[r][j]);
      // leftover slots hold junk that must be ignored
      for (int j = rows_slot[r].size(); j < LANES; j++) code.set_slot(r, j, pick(0, 65535));
      for (int d = rows_check[r].size(); d < CPW; d++) code.desc[r * CPW + d] = {1'b0, 31'($urandom)};
    end
    return code;
  endfunction
endclass

class chv_prior_gen;
  rand int unsigned erase_pct;
  rand int unsigned flip_pct;
  rand int unsigned strength;

  constraint c {
    erase_pct inside {[0:20]};
    flip_pct inside {[0:20]};
    strength inside {[1:31]};
  }

  // priors with saturated values placed next to erasures
  function void build(int n, output int prior[]);
    prior = new[n];
    for (int v = 0; v < n; v++) begin
      int magnitude = chv_code_gen::pick(1, strength);
      prior[v] = chv_code_gen::pick(0, 99) < flip_pct ? -magnitude : magnitude;
    end
    for (int v = 0; v < n; v++) begin
      if (chv_code_gen::pick(0, 99) < erase_pct) begin
        prior[v] = 0;
        if (v + 1 < n) prior[v + 1] = chv_code_gen::pick(0, 1) ? 31 : -31;
      end
    end
  endfunction
endclass

// error and syndrome for one job, in the code's image or random
function automatic void make_syndrome(chv_code code, int error_pct, bit random_synd,
                                      output bit e[], output bit s[]);
  e = new[code.n];
  foreach (e[v]) e[v] = chv_code_gen::pick(0, 999) < error_pct * 10;
  if (random_synd) begin
    s = new[code.m];
    foreach (s[c]) s[c] = chv_code_gen::pick(0, 1);
  end else begin
    code.syndrome_of(e, s);
  end
endfunction
