# constant tables such as the reciprocal seed table become logic here, because a ROM over 4,096 bits would be refused as a memory
yosys memory_collect
yosys memory_map -rom-only
