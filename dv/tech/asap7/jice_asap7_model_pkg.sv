// Instance register of the ASAP7 cell and macro models (simulation only).
//
// Every model notes its cell name and hierarchical path at time 0, so a testbench can check
// which macros a wrapper instantiated (and that a build without the mapping defines has none).
// With +asap7_models_verbose each instance is also printed.
package jice_asap7_model_pkg;

  // Two parallel queues rather than a queue of structs, so the models also run in Icarus
  string cell_names[$];
  string paths[$];

  function automatic void note_instance(string cell_name, string path);
    cell_names.push_back(cell_name);
    paths.push_back(path);
    if ($test$plusargs("asap7_models_verbose")) begin
      $display("asap7 model: %s %s", cell_name, path);
    end
  endfunction

  // Instances of cell_name below the hierarchy scope (of every cell when cell_name is "")
  function automatic int unsigned count_instances(string cell_name, string scope);
    int unsigned n = 0;
    string prefix = {scope, "."};
    foreach (paths[i]) begin
      string head = paths[i].substr(0, prefix.len() - 1);
      bit    below = (paths[i].len() > prefix.len()) && (head == prefix);
      if (below && ((cell_name == "") || (cell_names[i] == cell_name))) begin
        n++;
      end
    end
    return n;
  endfunction

endpackage : jice_asap7_model_pkg
