// Testbench mask of named assertions, for simulation only.
`ifndef SYNTHESIS
package omr_assert_pkg;

  // An entry names one assertion and a glob on the %m path of its module
  // ('*' any run of characters, '?' any one character). A Verilator library
  // (the core of a core_library test) holds its own copy of this package, so
  // the checks inside it see no entry, and masked_now does not count them.
  typedef struct {
    string name;
    string scope;
  } entry_t;

  // Cached by every assertion instance
  typedef struct packed {
    bit masked;
    bit expected;
  } state_t;

  entry_t      masks[$];
  entry_t      expects[$];
  int unsigned generation = 0;  // advanced on every change of the lists
  int unsigned masked_now = 0;  // instances masked at present
  int unsigned expected_failures = 0;

  // LIST MATCHING
  // These are kept out of line, because an inlined function is copied with
  // its strings into every assertion instance.
  function automatic bit glob(string pattern, string text);
    /*verilator no_inline_task*/
    int p = 0;
    int t = 0;
    int star = -1;
    int resume = 0;
    while (t < text.len()) begin
      if (p < pattern.len() && (pattern[p] == "?" || pattern[p] == text[t])) begin
        p++;
        t++;
      end else if (p < pattern.len() && pattern[p] == "*") begin
        star = p;
        resume = t;
        p++;
      end else if (star >= 0) begin
        p = star + 1;
        resume++;
        t = resume;
      end else begin
        return 0;
      end
    end
    while (p < pattern.len() && pattern[p] == "*") p++;
    return p == pattern.len();
  endfunction

  function automatic bit listed(const ref entry_t list[$], input string name, input string path);
    /*verilator no_inline_task*/
    foreach (list[i]) if (list[i].name == name && glob(list[i].scope, path)) return 1;
    return 0;
  endfunction

  // Called by an instance after every change of the lists. The lists are
  // passed in, because a function kept out of line must not read package
  // variables in Verilator.
  function automatic state_t lookup(const ref entry_t mask_list[$], const ref entry_t expect_list[$],
                                    input string name, input string path);
    /*verilator no_inline_task*/
    state_t now;
    now.masked   = listed(mask_list, name, path);
    now.expected = listed(expect_list, name, path);
    return now;
  endfunction

  function automatic state_t follow(bit was_masked, state_t now);
    if (now.masked && !was_masked) masked_now++;
    if (was_masked && !now.masked) masked_now--;
    return now;
  endfunction

  // A wildcard in the name could disable whole groups of checks, so every
  // entry must spell out the assertion it names.
  function automatic entry_t entry(string name, string scope);
    if (name == "") $fatal(1, "omr_assert_pkg: entry without an assertion name");
    for (int i = 0; i < name.len(); i++)
      if (name[i] == "*" || name[i] == "?") $fatal(1, "omr_assert_pkg: wildcard in the assertion name %s", name);
    if (scope == "") $fatal(1, "omr_assert_pkg: empty scope for %s", name);
    return '{name, scope};
  endfunction

  // MASK
  function automatic void mask(string name, string scope = "*");
    masks.push_back(entry(name, scope));
    generation++;
  endfunction

  function automatic void unmask(string name, string scope = "*");
    foreach (masks[i])
      if (masks[i].name == name && masks[i].scope == scope) begin
        masks.delete(i);
        generation++;
        return;
      end
    $fatal(1, "omr_assert_pkg: %s in %s was not masked", name, scope);
  endfunction

  // EXPECTED FAILURES
  // Only the self-check of the mask uses these: a failure of a listed
  // instance is counted and noted instead of reported as an error.
  function automatic void expect_failure(string name, string scope = "*");
    expects.push_back(entry(name, scope));
    generation++;
  endfunction

  function automatic void count_failure(string name, string path);
    expected_failures++;
    $display("omr_assert_pkg: expected failure of %s in %s", name, path);
  endfunction

  function automatic void clear();
    masks.delete();
    expects.delete();
    generation++;
  endfunction

endpackage
`endif
