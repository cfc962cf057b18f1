// Send review tests
