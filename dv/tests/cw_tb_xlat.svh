// Translation tests

  // Select a translation test by name, returning 0 when the name is not one
  task automatic run_xlat_test(string name, output bit known);
    known = 1;
    case (name)
      default: run_ntf_test(name, known);
    endcase
  endtask
