// Notification, teardown and management tests

  // Select a notification test by name, returning 0 when the name is not one
  task automatic run_ntf_test(string name, output bit known);
    known = 1;
    case (name)
      default: known = 0;
    endcase
  endtask
