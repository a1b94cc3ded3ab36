# Slack bounds that may be missing

proc finite {value} {
  if {[string is double -strict $value] && abs($value) < 1e20} {
    return $value
  }
  return none
}
proc lowest {a b} {
  if {$a == "none"} {
    return $b
  }
  if {$b == "none"} {
    return $a
  }
  return [expr {min($a, $b)}]
}
proc highest {a b} {
  if {$a == "none"} {
    return $b
  }
  if {$b == "none"} {
    return $a
  }
  return [expr {max($a, $b)}]
}
proc ps {value} {
  if {$value == "none"} {
    return none
  }
  return [format %.1f $value]
}
