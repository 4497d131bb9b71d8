// Macro model registry

package tb_macro_pkg;

  string kinds[$];
  string paths[$];

  // Record one macro instance
  function automatic void add(string kind, string path);
    kinds.push_back(kind);
    paths.push_back(path);
  endfunction

  // Count the instances of one kind below a scope
  function automatic int count(string kind, string scope);
    int total = 0;
    foreach (paths[index]) begin
      if (kinds[index] == kind && paths[index].substr(0, scope.len() - 1) == scope) total++;
    end
    return total;
  endfunction

endpackage
