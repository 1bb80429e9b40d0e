// ============================================================================
// hsm_ram_stats_pkg.sv : RAM access counts for tests
// ============================================================================

// Simulation only. Every RAM wrapper notes its accesses here through its
// bound checker, keyed by instance path. A wrapper that gives its mapping
// is listed in in_flops, which clear() keeps. A wrapper that gives none
// counts as a macro.
package hsm_ram_stats_pkg;

  longint unsigned reads[string];
  longint unsigned writes[string];
  bit in_flops[string];

  function automatic void enroll(string path, bit flops);
    in_flops[path] = flops;
  endfunction

  function automatic bit is_macro(string path);
    return !(in_flops.exists(path) && in_flops[path]);
  endfunction

  function automatic string kind(string path);
    if (!in_flops.exists(path)) return "mapping not given";
    return in_flops[path] ? "flops" : "macro";
  endfunction

  function automatic void note(string path, bit is_write);
    if (is_write) begin
      writes[path] = writes.exists(path) ? writes[path] + 1 : 1;
    end else begin
      reads[path] = reads.exists(path) ? reads[path] + 1 : 1;
    end
  endfunction

  function automatic bit contains(string text, string part);
    if (part.len() == 0) return 1'b1;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Accesses of every RAM whose path contains part
  function automatic longint unsigned total(string part);
    longint unsigned sum = 0;
    foreach (reads[path]) if (contains(path, part)) sum += reads[path];
    foreach (writes[path]) if (contains(path, part)) sum += writes[path];
    return sum;
  endfunction

  // The same, macros only
  function automatic longint unsigned macro_total(string part);
    longint unsigned sum = 0;
    foreach (reads[path]) if (contains(path, part) && is_macro(path)) sum += reads[path];
    foreach (writes[path]) if (contains(path, part) && is_macro(path)) sum += writes[path];
    return sum;
  endfunction

  function automatic void clear();
    reads.delete();
    writes.delete();
  endfunction

  function automatic void print();
    foreach (reads[path]) $display("ram %s reads %0d (%s)", path, reads[path], kind(path));
    foreach (writes[path]) $display("ram %s writes %0d (%s)", path, writes[path], kind(path));
  endfunction

endpackage
