class chv_code;
  int n;
  int m;
  int w;
  bit [15:0] slot[];
  bit [31:0] desc[];
  bit layer_end[];

  // decoding view, filled by prepare()
  int row_checks[];
  int row_active[];
  int desc_check[];
  int desc_weight[];
  int desc_start[];
  bit first_occ[];
  bit last_occ[];
  int check_start[];
  int check_count[];
  int check_var[];
  int edges;

  function new(int n, int m, int w);
    this.n = n;
    this.m = m;
    this.w = w;
    slot = new[w * LANES];
    desc = new[w * CPW];
    layer_end = new[w];
    foreach (slot[i]) slot[i] = 0;
    foreach (desc[i]) desc[i] = 0;
    foreach (layer_end[i]) layer_end[i] = 0;
  endfunction

  function void set_desc(int row, int index, int check, int weight, bit valid = 1'b1);
    desc[row * CPW + index] = {valid, 10'd0, weight[4:0], check[15:0]};
  endfunction

  function void set_slot(int row, int index, int variable);
    slot[row * LANES + index] = variable[15:0];
  endfunction

  function bit desc_valid(int row, int index);
    return desc[row * CPW + index][31];
  endfunction

  function int desc_wt(int row, int index);
    return int'(desc[row * CPW + index][20:16]);
  endfunction

  function int desc_chk(int row, int index);
    return int'(desc[row * CPW + index][15:0]);
  endfunction

  function chv_code copy();
    chv_code other = new(n, m, w);
    other.slot = slot;
    other.desc = desc;
    other.layer_end = layer_end;
    return other;
  endfunction

  // memory image
  function byte unsigned row_byte(int row, int addr);
    if (addr < 2 * LANES) begin
      bit [15:0] value = slot[row * LANES + addr / 2];
      return (addr % 2) ? value[15:8] : value[7:0];
    end
    if (addr < 2 * LANES + 4 * CPW) begin
      bit [31:0] value = desc[row * CPW + (addr - 2 * LANES) / 4];
      return value[8*((addr-2*LANES)%4)+:8];
    end
    if (addr == 3 * LANES) return {7'd0, layer_end[row]};
    return 0;
  endfunction

  function bit [63:0] row_beat(int row, int beat);
    bit [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i+:8] = row_byte(row, 8 * beat + i);
    return data;
  endfunction

  // beats of a row that lie outside the reserved bytes
  static function int row_beats();
    return 3 * LANES / 8 + 1;
  endfunction

  static function int row_addr(int row);
    return row * 4 * LANES;
  endfunction

  // check pass
  function void check_pass(output byte code, output int err_row, output int err_index);
    bit seen_check[int];
    bit in_layer[int];
    int total_edges = 0;
    int valid_count = 0;
    code = ERR_NONE;
    err_row = 0;
    err_index = 0;

    if (n < 1 || n > N_MAX || m < 1 || m > M_MAX || w < 1 || w > W_MAX) begin
      code = ERR_DIMS;
      return;
    end

    for (int r = 0; r < w; r++) begin
      bit seen_invalid = 0;
      int sum = 0;
      int count = 0;

      for (int d = 0; d < CPW; d++) begin
        if (desc_valid(r, d) && (desc_wt(r, d) == 0 || desc_wt(r, d) > MAX_WEIGHT)) begin
          code = ERR_WEIGHT;
          err_row = r;
          err_index = d;
          return;
        end
      end

      for (int d = 0; d < CPW; d++) begin
        if (!desc_valid(r, d)) begin
          seen_invalid = 1;
          continue;
        end
        sum += desc_wt(r, d);
        if (seen_invalid || sum > LANES) begin
          code = ERR_ROW_OVERFLOW;
          err_row = r;
          err_index = d;
          return;
        end
        count++;
      end

      for (int d = 0; d < count; d++) begin
        if (desc_chk(r, d) >= m) begin
          code = ERR_CHECK_RANGE;
          err_row = r;
          err_index = d;
          return;
        end
      end

      for (int d = 0; d < count; d++) begin
        if (seen_check.exists(desc_chk(r, d))) begin
          code = ERR_CHECK_REPEAT;
          err_row = r;
          err_index = d;
          return;
        end
        seen_check[desc_chk(r, d)] = 1;
      end

      for (int j = 0; j < sum; j++) begin
        if (slot[r * LANES + j] >= n) begin
          code = ERR_VAR_RANGE;
          err_row = r;
          err_index = j;
          return;
        end
      end

      for (int j = 0; j < sum; j++) begin
        for (int i = 0; i < j; i++) begin
          if (slot[r * LANES + i] % LANES == slot[r * LANES + j] % LANES) begin
            code = ERR_BANK_CONFLICT;
            err_row = r;
            err_index = j;
            return;
          end
        end
      end

      for (int j = 0; j < sum; j++) begin
        if (in_layer.exists(int'(slot[r * LANES + j]))) begin
          code = ERR_LAYER_REPEAT;
          err_row = r;
          err_index = j;
          return;
        end
      end

      for (int j = 0; j < sum; j++) in_layer[int'(slot[r * LANES + j])] = 1;
      if (layer_end[r]) in_layer.delete();
      total_edges += sum;
      valid_count += count;
    end

    if (total_edges > E_MAX) begin
      code = ERR_EDGES;
      return;
    end
    if (valid_count < m) code = ERR_CHECK_MISSING;
  endfunction

  // decoding view of a table that passed
  function void prepare();
    int seen_at[];
    int fill[];
    row_checks = new[w];
    row_active = new[w];
    desc_check = new[w * CPW];
    desc_weight = new[w * CPW];
    desc_start = new[w * CPW];
    first_occ = new[w * LANES];
    last_occ = new[w * LANES];
    check_start = new[m];
    check_count = new[m];
    seen_at = new[n];
    edges = 0;
    foreach (seen_at[v]) seen_at[v] = -1;
    foreach (check_count[c]) check_count[c] = 0;

    for (int r = 0; r < w; r++) begin
      int start = 0;
      row_checks[r] = 0;
      for (int d = 0; d < CPW && desc_valid(r, d); d++) begin
        desc_check[r * CPW + d] = desc_chk(r, d);
        desc_weight[r * CPW + d] = desc_wt(r, d);
        desc_start[r * CPW + d] = start;
        check_count[desc_chk(r, d)] = desc_wt(r, d);
        start += desc_wt(r, d);
        row_checks[r]++;
      end
      row_active[r] = start;
      edges += start;
      for (int j = 0; j < LANES; j++) begin
        first_occ[r * LANES + j] = 0;
        last_occ[r * LANES + j] = 0;
      end
      for (int j = 0; j < start; j++) begin
        int v = slot[r * LANES + j];
        if (seen_at[v] < 0) first_occ[r * LANES + j] = 1;
        else last_occ[seen_at[v]] = 0;
        last_occ[r * LANES + j] = 1;
        seen_at[v] = r * LANES + j;
      end
    end

    check_var = new[edges];
    fill = new[m];
    begin
      int total = 0;
      for (int c = 0; c < m; c++) begin
        check_start[c] = total;
        fill[c] = 0;
        total += check_count[c];
      end
    end
    for (int r = 0; r < w; r++) begin
      for (int d = 0; d < row_checks[r]; d++) begin
        int c = desc_check[r * CPW + d];
        for (int j = 0; j < desc_weight[r * CPW + d]; j++) begin
          check_var[check_start[c] + fill[c]] = slot[r * LANES + desc_start[r * CPW + d] + j];
          fill[c]++;
        end
      end
    end
  endfunction

  // H e + s, one bit per check
  function void parity(input bit e[], input bit s[], output bit out[]);
    out = new[m];
    for (int c = 0; c < m; c++) begin
      bit value = s[c];
      for (int i = 0; i < check_count[c]; i++) value ^= e[check_var[check_start[c] + i]];
      out[c] = value;
    end
  endfunction

  function bit satisfies(bit e[], bit s[]);
    bit out[];
    parity(e, s, out);
    foreach (out[c]) if (out[c]) return 0;
    return 1;
  endfunction

  function void syndrome_of(input bit e[], output bit s[]);
    bit zero[];
    zero = new[m];
    foreach (zero[c]) zero[c] = 0;
    parity(e, zero, s);
  endfunction

  function int ic();
    return 2 * w + 25 + SNAPSHOTS;
  endfunction

  // one restore window of IC for every trial started
  function int rc(int trials);
    return (n + LANES - 1) / LANES + trials * ic() + (w + 25 + SNAPSHOTS) + 1 + (n + 63) / 64 + 4;
  endfunction
endclass
