  // corruption campaign, table loading, statistics, resets and backpressure
