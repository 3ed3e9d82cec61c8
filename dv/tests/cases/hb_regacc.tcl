# IDCODE, register access through REGACC and a March C- run, driven by OpenOCD
set hb_tap hb.tap

proc hexval {text} {
  set text [string trim $text]
  if {[string match -nocase "0x*" $text]} { set text [string range $text 2 end] }
  scan $text %x value
  return $value
}

# One REGACC scan: 32 data bits, then the word address, write and GO bits
proc ra_scan {go write addr data} {
  global hb_tap hb_idle
  set control [expr {(($addr >> 2) & 0x3ff) | ($write << 10) | ($go << 11)}]
  set out [drscan $hb_tap 32 [format 0x%08x $data] 12 [format 0x%03x $control]]
  runtest $hb_idle
  return [list [hexval [lindex $out 0]] [hexval [lindex $out 1]]]
}

# Starts an access and polls until DONE with BUSY clear
proc ra_access {write addr data} {
  ra_scan 1 $write $addr $data
  for {set poll 0} {$poll < 64} {incr poll} {
    lassign [ra_scan 0 0 0 0] rdata flags
    if {($flags & 0x1) && !($flags & 0x2)} {
      if {$flags & 0x8} { error [format "access to 0x%03x ended with ERROR" $addr] }
      return $rdata
    }
  }
  error [format "access to 0x%03x never completed" $addr]
}

proc reg_write {addr data} { ra_access 1 $addr $data }
proc reg_read {addr} { return [ra_access 0 $addr 0] }

proc expect {what got want} {
  if {$got != $want} { error [format "%s is 0x%08x, expected 0x%08x" $what $got $want] }
  echo [format "hb: %s 0x%08x" $what $got]
}

proc hb_main {} {
  global hb_tap hb_group_en hb_mem_en hb_expect_done hb_expect_fail hb_expect_id

  irscan $hb_tap 0x1
  expect IDCODE [hexval [drscan $hb_tap 32 0]] 0x1b157a5b

  irscan $hb_tap 0x8
  expect ID [reg_read 0x000] $hb_expect_id
  reg_write 0x044 0x5a5ac3c3
  expect SCRATCH [reg_read 0x044] 0x5a5ac3c3

  # March C- on the memories the testbench chose
  reg_write 0x024 0x7ff
  reg_write 0x00c 0x4
  reg_write 0x010 $hb_group_en
  reg_write 0x014 $hb_mem_en
  reg_write 0x018 0xffff
  reg_write 0x008 0x1
  set status 0
  for {set poll 0} {$poll < 4000} {incr poll} {
    set status [reg_read 0x020]
    if {$status & 0x2} break
  }
  if {!($status & 0x2)} { error "STATUS.DONE never rose" }
  expect MEM_DONE [reg_read 0x028] $hb_expect_done
  expect MEM_FAIL [reg_read 0x02c] $hb_expect_fail
  set want_pass [expr {$hb_expect_fail == 0 ? 0x4 : 0}]
  expect STATUS.PASS [expr {$status & 0x4}] $want_pass
}

if {[catch {hb_main} message]} {
  echo "hb: FAIL $message"
  shutdown error
} else {
  echo "hb: PASS"
  shutdown
}
