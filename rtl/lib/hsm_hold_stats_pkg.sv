// ============================================================================
// hsm_hold_stats_pkg.sv : idle cycles checked by each idle hold checker
// ============================================================================

// Simulation only. Every hsm_idle_chk enrolls its instance path here and
// adds one for each cycle in which it compared its bus.
package hsm_hold_stats_pkg;

  string           paths [$];
  longint unsigned cycles[$];

  function automatic int enroll(string path);
    paths.push_back(path);
    cycles.push_back(0);
    return paths.size() - 1;
  endfunction

  function automatic void note(int index);
    cycles[index]++;
  endfunction

  function automatic bit contains(string text, string part);
    if (part.len() == 0) return 1'b1;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Checkers whose path contains part
  function automatic int checkers(string part);
    int count = 0;
    foreach (paths[i]) if (contains(paths[i], part)) count++;
    return count;
  endfunction

  // Of those, the ones that never compared their bus
  function automatic int unchecked(string part);
    int count = 0;
    foreach (paths[i]) if (contains(paths[i], part) && cycles[i] == 0) count++;
    return count;
  endfunction

  function automatic longint unsigned fewest(string part);
    longint unsigned least = '1;
    foreach (paths[i]) if (contains(paths[i], part) && cycles[i] < least) least = cycles[i];
    return least;
  endfunction

  function automatic void clear();
    foreach (cycles[i]) cycles[i] = 0;
  endfunction

  function automatic void print(string part);
    foreach (paths[i]) begin
      if (contains(paths[i], part)) $display("idle hold %s: %0d cycles checked", paths[i], cycles[i]);
    end
  endfunction

endpackage
