// Send error, teardown and reset tests
