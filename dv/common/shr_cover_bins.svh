// Hits and goals of every bin of one cover point. The simulators' own coverage
// figures are not portable, so each test prints these counts and the suite's
// sum is checked against the goals after the run.
class shr_cover_bins;

  string point;
  string names[$];
  int hits[string];
  int goals[string];

  function new(string point);
    this.point = point;
  endfunction

  function void add(string name, int goal);
    names.push_back(name);
    hits[name]  = 0;
    goals[name] = goal;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) begin
      $error("cover point %s has no bin %s", point, name);
      return;
    end
    hits[name]++;
  endfunction

  function void report();
    foreach (names[i]) begin
      $display("cover %s.%s %0d %0d", point, names[i], hits[names[i]], goals[names[i]]);
    end
  endfunction

endclass
