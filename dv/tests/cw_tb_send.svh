// Send and receive tests
