# Area figures of make synth-count from the Yosys reports, against the limits
# given as -v mul_limit, ram_limit and flop_limit. A report that does not
# parse fails the count.

function fail(message) {
  print "FAIL synth-count: " message
  status = 1
}

function plain(name) {
  gsub(/[\\"]/, "", name)
  return name
}

BEGIN {
  if (mul_limit !~ /^[0-9]+$/ || ram_limit !~ /^[0-9]+$/ || flop_limit !~ /^[0-9]+$/) {
    fail("limits not given")
  }
}

# select -count
FILENAME ~ /mul_wide\.txt$/ && /^[0-9]+ objects\.$/ {
  mul_wide = $1
  mul_wide_lines++
}
FILENAME ~ /mul_all\.txt$/ && /^[0-9]+ objects\.$/ {
  mul_all = $1
  mul_all_lines++
}

# stat: memory bits per module, ahead of the hierarchy summary
FILENAME ~ /mem_stat\.txt$/ {
  if (/^=== design hierarchy ===/) {
    summary = 1
  } else if (/^=== /) {
    stat_module = $2
  } else if (!summary && $2 == "memory" && $3 == "bits") {
    stat_bits += $1
    if (stat_module ~ /^gsic_ram_/) stat_wrapped += $1
  }
}

# dump m:*: one line per array, "memory [width W] [offset O] size S NAME"
FILENAME ~ /mem_list\.txt$/ {
  if ($1 == "module") {
    list_module = plain($2)
  } else if ($1 == "memory") {
    width = 1
    size = ""
    for (field = 2; field < NF; field += 2) {
      if ($field == "width") width = $(field + 1)
      else if ($field == "size") size = $(field + 1)
    }
    if (list_module == "" || width !~ /^[0-9]+$/ || size !~ /^[0-9]+$/) {
      fail("array line not understood: " $0)
    } else {
      arrays++
      array_name[arrays] = list_module "/" plain($NF)
      array_width[arrays] = width
      array_size[arrays] = size
      array_wrapped[arrays] = (list_module ~ /^gsic_ram_/)
    }
  }
}

# dump t:$memwr_v2: the MEMID of every write port
FILENAME ~ /mem_write\.txt$/ {
  if ($1 == "module") write_module = plain($2)
  else if ($1 == "parameter" && $2 == "\\MEMID") written[write_module "/" plain($3)] = 1
}

END {
  if (mul_wide_lines != 1 || mul_all_lines != 1) {
    fail("multiplier counts not found")
    mul_wide = mul_all = "not found"
  }
  if (!summary) fail("no design hierarchy in the stat report")
  if (arrays == 0) fail("no array in the memory list")

  for (entry = 1; entry <= arrays; entry++) {
    bits = array_width[entry] * array_size[entry]
    all_bits += bits
    if (array_wrapped[entry]) {
      wrapped_bits += bits
      wrapped_arrays++
    } else if (array_name[entry] in written) {
      flop_bits += bits
      flop_arrays++
      if (bits > largest_bits) {
        largest_bits = bits
        largest = entry
        largest_ties = 0
      } else if (bits == largest_bits) {
        largest_ties++
      }
    } else {
      table_bits += bits
      table_arrays++
    }
    if (!array_wrapped[entry] && bits > flop_limit) {
      fail(sprintf("%s is %d x %d = %d bits outside a RAM wrapper, over %d", array_name[entry],
                   array_size[entry], array_width[entry], bits, flop_limit))
    }
  }
  if (wrapped_arrays == 0) fail("no array behind a RAM wrapper")
  if (flop_arrays == 0) fail("no flop store")
  if (all_bits != stat_bits || wrapped_bits != stat_wrapped) {
    fail(sprintf("the memory list (%d bits, %d wrapped) and stat (%d, %d) disagree", all_bits,
                 wrapped_bits, stat_bits, stat_wrapped))
  }

  print "multipliers wider than 8x8: " mul_wide " (limit " mul_limit ")"
  print "multipliers of any width: " mul_all
  print "RAM wrapper bits: " wrapped_bits " in " wrapped_arrays " arrays (limit " ram_limit ")"
  print "flop store bits: " flop_bits " in " flop_arrays " arrays outside the RAM wrappers"
  if (largest) {
    print "largest flop store: " array_name[largest] ", " array_size[largest] " x " \
          array_width[largest] " = " largest_bits " bits (limit " flop_limit ")" \
          (largest_ties ? ", and " largest_ties " more of that size" : "")
  }
  print "constant table bits: " table_bits " in " table_arrays " arrays"
  print "all storage-array bits: " all_bits

  if (mul_wide_lines == 1 && mul_wide > mul_limit) {
    fail("multipliers wider than 8x8 " mul_wide ", over " mul_limit)
  }
  if (wrapped_bits > ram_limit) fail("RAM wrapper bits " wrapped_bits ", over " ram_limit)
  exit status
}
