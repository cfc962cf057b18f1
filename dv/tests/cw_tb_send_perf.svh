// Send target measurements
