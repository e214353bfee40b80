class chv_job;
  rand bit [7:0] tag;
  rand int unsigned max_iter;
  rand int unsigned trial_iter;
  rand int unsigned depth;
  rand int unsigned k;
  rand int unsigned budget;
  rand int unsigned window;
  rand int unsigned norm;
  rand bit prior_buffer;
  rand bit [15:0] seed;
  bit search_allowed;

  // filled by the host
  int prior[];
  bit synd[];
  bit error[];

  constraint legal_c {
    max_iter inside {[1:12]};
    trial_iter inside {[1:6]};
    window inside {[1:8]};
    norm inside {[0:3]};
    k inside {[0:K_MAX]};
    depth inside {[0:SNAPSHOTS]};
    budget inside {[0:12]};
    if (!search_allowed) (depth == 0 || k == 0 || budget == 0);
  }

  function new();
    search_allowed = 0;
    max_iter = 20;
    trial_iter = 1;
    window = 8;
    norm = 2;
  endfunction

  function bit search_on();
    return depth != 0 && k != 0 && budget != 0;
  endfunction

  function bit settings_ok();
    if (max_iter < 1 || max_iter > 255) return 0;
    if (depth > SNAPSHOTS || k > K_MAX) return 0;
    if (window < 1 || window > HIST) return 0;
    if (norm > 3) return 0;
    if (search_on() && (trial_iter < 1 || trial_iter > 255)) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf("tag %0d iter %0d trial %0d depth %0d k %0d budget %0d window %0d norm %0d buf %0d seed %0h",
                     tag, max_iter, trial_iter, depth, k, budget, window, norm, prior_buffer, seed);
  endfunction
endclass

typedef class chv_snapshot;

class chv_result;
  bit [7:0] tag;
  int status;
  bit has_corr;
  bit [7:0] err;
  int iterations;
  int trials;
  int best_u;
  int sweeps;
  bit [63:0] corr[];

  // model-only details
  int parity_pass;
  int late_last;
  int deepest;
  bit abort_phase_end;
  int first_cands[$];
  int first_sweep;
  int first_late[$];
  int first_fast;
  bit first_satisfied;
  chv_snapshot trial_base[$];
  int trial_var[$];

  function void set_corr(bit e[], int n);
    corr = new[(n + 63) / 64];
    foreach (corr[i]) corr[i] = 0;
    for (int v = 0; v < n; v++) corr[v / 64][v % 64] = e[v];
    has_corr = 1;
  endfunction

  function bit corr_bit(int v);
    return corr[v / 64][v % 64];
  endfunction

  function string describe();
    string text;
    text = $sformatf("tag %0d status %0d corr %0d err %02h iter %0d trials %0d bestu %0d sweeps %0d",
                     tag, status, has_corr, err, iterations, trials, best_u, sweeps);
    return text;
  endfunction

  // compare against an expected result, one message per field
  function int compare(chv_result expected, ref string lines[$]);
    int errors = 0;
    if (tag != expected.tag) begin
      lines.push_back($sformatf("tag expected %0d got %0d", expected.tag, tag));
      errors++;
    end
    if (status != expected.status) begin
      lines.push_back($sformatf("status expected %0d got %0d", expected.status, status));
      errors++;
    end
    if (err != expected.err) begin
      lines.push_back($sformatf("error code expected %02h got %02h", expected.err, err));
      errors++;
    end
    if (has_corr != expected.has_corr) begin
      lines.push_back($sformatf("correction bit expected %0d got %0d", expected.has_corr, has_corr));
      errors++;
    end
    if (iterations != expected.iterations) begin
      lines.push_back($sformatf("iterations expected %0d got %0d", expected.iterations, iterations));
      errors++;
    end
    if (trials != expected.trials) begin
      lines.push_back($sformatf("trials expected %0d got %0d", expected.trials, trials));
      errors++;
    end
    if (best_u != expected.best_u) begin
      lines.push_back($sformatf("best U expected %0d got %0d", expected.best_u, best_u));
      errors++;
    end
    if (sweeps != expected.sweeps) begin
      lines.push_back($sformatf("sweeps expected %0d got %0d", expected.sweeps, sweeps));
      errors++;
    end
    if (has_corr && expected.has_corr) begin
      if (corr.size() != expected.corr.size()) begin
        lines.push_back($sformatf("correction beats expected %0d got %0d", expected.corr.size(), corr.size()));
        errors++;
      end else begin
        foreach (corr[i]) begin
          if (corr[i] != expected.corr[i]) begin
            lines.push_back($sformatf("correction word %0d expected %016h got %016h", i, expected.corr[i], corr[i]));
            errors++;
          end
        end
      end
    end
    return errors;
  endfunction
endclass
