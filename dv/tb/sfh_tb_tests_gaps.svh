  // gap table and arbiter: out-of-order fills, session start, window limit, request sink, counters
