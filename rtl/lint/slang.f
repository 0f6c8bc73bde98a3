// slang waivers, each under the line that gives its reason

// Casts of a PID index to PidWidth widen it in every configuration but MTT,
// whose 128 PIDs make the two widths equal
-Wno-useless-cast
