  // hedge gate: pending decisions, values after restores, flips and scans, start-up state
