class chv_tests_search extends chv_tests;
  int search_k = 8;
  int trial_iter = 10;
  int budget = 32;
  int window = 8;

  function new(chv_env env);
    super.new(env);
  endfunction

  static task run(chv_env env, string cases, string labels, int max_jobs);
    chv_tests_search tests = new(env);
    void'($value$plusargs("SEARCH_K=%d", tests.search_k));
    void'($value$plusargs("SEARCH_TRIAL_ITER=%d", tests.trial_iter));
    void'($value$plusargs("SEARCH_BUDGET=%d", tests.budget));
    tests.cases_search(cases, labels, max_jobs);
  endtask

  task automatic cases_search(string cases, string labels, int max_jobs);
    string case_list[$];
    string label_list[$];
    split(cases, case_list);
    split(labels, label_list);
    $display("search settings: depth %0d, K %0d, trial iterations %0d, budget %0d, window %0d, seed job index + 1",
             SNAPSHOTS, search_k, trial_iter, budget, window);
    foreach (case_list[c])
      foreach (label_list[l]) search_case(case_list[c], label_list[l], max_jobs);
    target("cycle bound", env.bound_misses == 0);
    print_targets();
  endtask

  function chv_job case_job(int index, int max_iter, int norm, bit search);
    chv_job job = new();
    job.tag = index;
    job.max_iter = max_iter;
    job.norm = norm;
    job.prior_buffer = index % 2;
    job.window = window;
    job.seed = index + 1;
    job.depth = search ? SNAPSHOTS : 0;
    job.k = search ? search_k : 0;
    job.budget = search ? budget : 0;
    job.trial_iter = search ? trial_iter : 1;
    return job;
  endfunction

  task automatic search_case(string case_name, string label, int max_jobs);
    string dir = {"dv/tests/cases/", case_name, "/"};
    string suffix = large_build() ? "_l64" : "_l16";
    string table_path = {dir, "table", suffix, ".txt"};
    string jobs_path;
    string stem;
    chv_code code;
    int fd;
    string line;
    int n;
    int m;
    int count;
    int max_iter;
    int norm;
    int prior[];
    int index[$];
    bit synd[$][];

    read_case_table(table_path, code);
    if (code == null) return;
    jobs_path = {dir, "jobs_", label, suffix, ".txt"};
    fd = $fopen(jobs_path, "r");
    if (fd == 0) begin
      jobs_path = {dir, "jobs_", label, ".txt"};
      fd = $fopen(jobs_path, "r");
    end
    if (fd == 0) begin
      chv_log::error($sformatf("cannot open the jobs file of %s %s", case_name, label));
      return;
    end

    // jobs file
    void'($fgets(line, fd));
    void'($fscanf(fd, "%d %d %d %d %d", n, m, count, max_iter, norm));
    void'($fscanf(fd, "%s", line));
    prior = new[n];
    foreach (prior[v]) void'($fscanf(fd, "%d", prior[v]));
    for (int k = 0; k < count && k < max_jobs; k++) begin
      int job_index;
      int words;
      string field;
      bit s[];
      bit e[];
      void'($fscanf(fd, "%s %d %s %d", line, job_index, field, words));
      if (!read_words(fd, words, m, s)) chv_log::error($sformatf("%s: bad syndrome line %0d", jobs_path, k));
      void'($fscanf(fd, "%s %d", line, words));
      if (!read_words(fd, words, n, e)) chv_log::error($sformatf("%s: bad error line %0d", jobs_path, k));
      void'($fgets(line, fd));
      index.push_back(job_index);
      synd.push_back(s);
    end
    $fclose(fd);

    env.load_table(code);
    env.commit(code);
    if (env.code == null) return;
    env.load_priors(0, prior);
    env.load_priors(1, prior);

    void'($system("mkdir -p build/results"));
    stem = $sformatf("build/results/%s_%s_%s", case_name, label, BUILD);
    for (int search = 0; search < 2; search++) begin
      string out_path = {stem, search ? "_search.txt" : "_plain.txt"};
      env.results_fd = $fopen(out_path, "w");
      if (env.results_fd == 0) chv_log::error($sformatf("cannot write %s", out_path));
      env.submitted = 0;
      env.reg_write(`CHV_REG_CNT_CLEAR, 1);
      env.model_sweeps = 0;
      env.model_slots = 0;
      env.model_parity_passes = 0;
      env.model_failed = 0;

      foreach (synd[k]) begin
        chv_job job = case_job(index[k], max_iter, norm, search);
        chv_expect exp;
        env.submit(job, exp);
        env.send_syndrome(exp, synd[k]);
      end
      env.drain();
      if (env.results_fd != 0) $fclose(env.results_fd);
      env.results_fd = 0;
      check_counters({case_name, " ", label, search ? " search" : " plain"});
      $display("results written to %s", out_path);
    end

    search_target(jobs_path, {stem, "_plain.txt"}, {stem, "_search.txt"}, table_path);
  endtask

  task automatic check_counters(string what);
    bit [31:0] slots;
    bit [31:0] sweeps;
    bit [31:0] jobs;
    bit [31:0] failed;
    env.reg_read(`CHV_REG_PERF_SLOTS, slots);
    env.reg_read(`CHV_REG_PERF_SWEEPS, sweeps);
    env.reg_read(`CHV_REG_CNT_JOBS, jobs);
    env.reg_read(`CHV_REG_CNT_FAILED, failed);
    if (jobs != env.submitted || failed != env.model_failed)
      chv_log::error($sformatf("%s: CNT_JOBS %0d and CNT_FAILED %0d, expected %0d and %0d", what, jobs, failed,
                               env.submitted, env.model_failed));
    if (sweeps != env.model_sweeps)
      chv_log::error($sformatf("%s: PERF_SWEEPS %0d, the jobs' sweeps add up to %0d", what, sweeps,
                               env.model_sweeps));
    if (slots != env.model_slots)
      chv_log::error($sformatf("%s: PERF_SLOTS %0d, sweeps times edges give %0d", what, slots, env.model_slots));
  endtask

  // the script decides the misses, the test only collects them
  task automatic search_target(string jobs_path, string plain_path, string search_path, string table_path);
    string rate_path = {search_path, ".rate"};
    string command = $sformatf("${PYTHON:-python3} dv/py/search_rate.py --table %s %s %s %s > %s 2>&1", table_path,
                               jobs_path, plain_path, search_path, rate_path);
    int status = $system(command);
    int fd;
    string line;
    bit measured = 0;

    fd = $fopen(rate_path, "r");
    while (fd != 0 && !$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() == 0) continue;
      $display("measured %s: %s", search_path, line);
      if (find(line, "resolved ") == 0 && find(line, " fraction ") > 0) measured = 1;
      if (find(line, "MISS: ") == 0) target($sformatf("%s (%s)", line.substr(6, line.len() - 1), search_path), 0);
    end
    if (fd != 0) $fclose(fd);
    if (status != 0) chv_log::error($sformatf("search-rate script ended with status %0d: %s", status, command));
    else if (!measured) chv_log::error($sformatf("no resolution figure in %s", rate_path));
  endtask
endclass
