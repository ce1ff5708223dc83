# Net order of the gate-level observation points, proven with Yosys sat

set timeout 120
set payload_fp16 [expr {[info exists ::env(GATE_PAYLOAD_FP16)] && $::env(GATE_PAYLOAD_FP16) == 1}]

# Wrapper map
# Each assign in the wrapper gives a probe, or one element of an array probe, with its netlist
# nets most significant first. The relations below only name probe bits through this map, so a
# net out of place in the wrapper sets or reads the wrong net and the proof fails.
set probe_nets [dict create]
set handle [open $::env(GATE_WRAPPER)]
set text [read $handle]
close $handle

# Wrapper branches of the other build are dropped, as Verilator drops them
set defines [expr {$payload_fp16 ? {GATE_LEVEL GATE_FP16} : {GATE_LEVEL}}]
set taken {}
set lines {}
foreach line [split $text \n] {
    if {[regexp {^\s*`(ifdef|ifndef)\s+(\w+)} $line - directive macro]} {
        lappend taken [expr {([lsearch -exact $defines $macro] >= 0) == ($directive eq "ifdef")}]
    } elseif {[regexp {^\s*`else\M} $line]} {
        lset taken end [expr {![lindex $taken end]}]
    } elseif {[regexp {^\s*`endif\M} $line]} {
        set taken [lrange $taken 0 end-1]
    } elseif {[lsearch -exact $taken 0] < 0} {
        lappend lines $line
    }
}
if {[llength $taken] > 0} {
    error "gate-order: the wrapper leaves an `ifdef open"
}
set text [join $lines \n]

foreach {- lhs body} [regexp -all -inline {assign\s+([\w\[\]]+)\s*=\s*([^;]*);} $text] {
    set nets [regexp -all -inline {u_netlist\.(?:\\\S+|\w+)} $body]
    if {[llength $nets] > 0} {
        if {[dict exists $probe_nets $lhs]} {
            error "gate-order: the wrapper assigns $lhs twice"
        }
        dict set probe_nets $lhs [string map {u_netlist. {}} $nets]
    }
}

# Probe bits from lsb up, least significant first
proc bits {probe {lsb 0} {width 0}} {
    global probe_nets
    if {![dict exists $probe_nets $probe]} {
        error "gate-order: the wrapper has no assign for $probe"
    }
    set nets [lreverse [dict get $probe_nets $probe]]
    if {$width == 0} {
        set width [expr {[llength $nets] - $lsb}]
    }
    if {$lsb + $width > [llength $nets]} {
        error "gate-order: the wrapper gives $probe [llength $nets] nets"
    }
    return [lrange $nets $lsb [expr {$lsb + $width - 1}]]
}

proc elements {probe count} {
    set nets {}
    for {set element 0} {$element < $count} {incr element} {
        lappend nets {*}[bits "$probe\[$element\]"]
    }
    return $nets
}

proc port {name lsb width} {
    set nets {}
    for {set index $lsb} {$index < $lsb + $width} {incr index} {
        lappend nets "$name\[$index\]"
    }
    return $nets
}

proc signal {nets} {
    return [join [lreverse $nets] ,]
}

proc constant {width value} {
    set digits ""
    for {set index [expr {$width - 1}]} {$index >= 0} {incr index -1} {
        append digits [expr {($value >> $index) & 1}]
    }
    return "$width'b$digits"
}

proc patterns {nets} {
    set result {}
    foreach net $nets {
        lappend result "w:[string map {[ \\[ ] \\]} [string trimleft $net \\]]"
    }
    return $result
}

# Position codes
# Pattern j gives position p bit j of p + 1. Every position then sees a one and a zero, and no
# two positions see the same series, so the patterns tell every net of a field apart.
proc pattern_count {positions} {
    set count 1
    while {(1 << $count) < $positions + 2} {
        incr count
    }
    return $count
}

proc code {pattern position} {
    return [expr {(($position + 1) >> $pattern) & 1}]
}

proc word {pattern first width} {
    set value 0
    for {set bit 0} {$bit < $width} {incr bit} {
        set value [expr {$value | ([code $pattern [expr {$first + $bit}]] << $bit)}]
    }
    return $value
}

# Netlist graph
# Yosys select takes minutes for the cones on this netlist, so we write the netlist out once
# and walk it here. Each net gets the operands of its gate or the D input of its flip-flop.
proc load_graph {} {
    global operands data_input
    set handle [file tempfile path order_graph.v]
    close $handle
    yosys write_verilog -noattr -norename $path
    set handle [open $path]
    set text [read $handle]
    close $handle
    file delete $path
    set operands [dict create]
    set data_input [dict create]
    foreach {- net expression} [regexp -all -inline -line {^\s*assign (\S+)\s*= ([^;]*);} $text] {
        set inputs {}
        foreach token [regexp -all -inline {[^\s~&|]+} $expression] {
            if {![string match {*'*} $token]} {
                lappend inputs [string trimleft $token \\]
            }
        }
        dict set operands [string trimleft $net \\] $inputs
    }
    foreach {- net input} [regexp -all -inline -line {^\s+(\S+)\s*<=\s*(\S+)\s*;} $text] {
        dict set data_input [string trimleft $net \\] [string trimleft $input \\]
    }
}

# Cone selection
# A group {nets depth} takes the logic of its nets back through depth stages of flip-flops.
# Every run starts from an unknown state, so a flip-flop left out can only take more values
# than it really could, and a proof that holds without it holds with it.
proc cone {groups} {
    global operands data_input
    set queue {}
    foreach {nets depth} $groups {
        foreach net $nets {
            lappend queue [string trimleft $net \\] $depth
        }
    }
    set left [dict create]
    set driven {}
    for {set index 0} {$index < [llength $queue]} {incr index 2} {
        set net [lindex $queue $index]
        set depth [lindex $queue [expr {$index + 1}]]
        set flop [expr {[dict exists $data_input $net] && $depth > 0}]
        if {[dict exists $left $net]} {
            if {[dict get $left $net] >= $depth} {
                continue
            }
            if {$flop && [dict get $left $net] == 0} {
                lappend driven "ath_rsu/$net"
            }
        } elseif {$flop || [dict exists $operands $net]} {
            lappend driven "ath_rsu/$net"
        }
        dict set left $net $depth
        if {[dict exists $operands $net]} {
            foreach input [dict get $operands $net] {
                lappend queue $input $depth
            }
        } elseif {$flop} {
            lappend queue [dict get $data_input $net] [expr {$depth - 1}]
        }
    }
    set handle [file tempfile path order_cone.txt]
    puts $handle [join $driven \n]
    close $handle
    yosys select -read $path
    file delete $path
    # One step adds the driver of each net and nothing behind it
    yosys select % %ci1
}

# Cut nets take any value in every step
proc cut {nets} {
    global operands data_input
    yosys select -set order_drivers {*}[patterns $nets] %% %a %ci1 c:* %i
    yosys delete @order_drivers
    foreach net $nets {
        dict unset operands [string trimleft $net \\]
        dict unset data_input [string trimleft $net \\]
    }
}

# Relation check
# Sets and expects are {step nets value}. The expects cover one list of nets in every step from
# the first one to the last, and their values ride on an extra input, so that one run proves a
# whole stream. A second run with every expected value inverted must fail. If it passed, the
# sets would leave no trace at all and the first proof would mean nothing.
proc check {name steps sets expects} {
    global timeout
    set start [clock seconds]
    set options [list -seq $steps -timeout $timeout]
    foreach item $sets {
        lassign $item step nets value
        lappend options -set-at $step [signal $nets] [constant [llength $nets] $value]
    }
    set observed [lindex $expects 0 1]
    set first [lindex $expects 0 0]
    set width [llength $observed]
    set carrier [signal [port order_expect 0 $width]]
    if {[llength $expects] != $steps - $first + 1} {
        error "gate-order: $name expects no value in some step"
    }
    set proof {}
    set inverse {}
    foreach item $expects {
        lassign $item step nets value
        if {$nets ne $observed} {
            error "gate-order: $name expects other nets in step $step"
        }
        lappend proof -set-at $step $carrier [constant $width $value]
        lappend inverse -set-at $step $carrier [constant $width [expr {~$value}]]
    }
    set goal [list -prove-skip [expr {$first - 1}] -prove [signal $observed] $carrier]
    yosys log "gate-order: $name"
    yosys sat {*}$options {*}$proof {*}$goal -verify
    yosys sat {*}$options {*}$inverse {*}$goal -falsify
    puts "gate-order: $name holds ([expr {[clock seconds] - $start}] s)"
}

# Pattern separation
# Two nets that are expected to carry the same value in every step can be swapped in the
# wrapper without failing a proof. This stops the run before any proof if the expects of a
# relation leave two of the given nets with the same series.
proc separated {name nets expects} {
    set series [dict create]
    foreach net $nets {
        dict set series $net {}
    }
    foreach item $expects {
        lassign $item step observed value
        set index 0
        foreach net $observed {
            if {[dict exists $series $net]} {
                dict lappend series $net [expr {($value >> $index) & 1}]
            }
            incr index
        }
    }
    set owners [dict create]
    dict for {net values} $series {
        if {[dict exists $owners $values]} {
            error "gate-order: $name expects the same values on $net and [dict get $owners $values]"
        }
        dict set owners $values $net
    }
}

# Each relation is {name groups cuts checks}
set relations {}
set context_nets [elements ctx_state 4]
set reset [bits rst_n_r]

# Register reads
# From any state, a read returns the register one cycle later. The probe nets get a pattern in
# every step, so their own flip-flops stay out. The reads go back to back, which the bus never
# does, so the PREADY flip-flop stays out too. A read is {address data_lsb first width}: it
# returns positions first up from data bit data_lsb.
proc reads {name positions reads} {
    global reset
    set sets {}
    set expects {}
    set step 1
    for {set pattern 0} {$pattern < [pattern_count [llength $positions]]} {incr pattern} {
        foreach read $reads {
            lassign $read address data_lsb first width
            lappend sets [list $step {i_apb_psel i_apb_penable} 3] [list $step i_apb_pwrite 0] \
                [list $step $reset 1] [list $step o_apb_pready 0] \
                [list $step [port i_apb_paddr 0 12] $address]
            set index 0
            foreach net $positions {
                lappend sets [list $step [list $net] [code $pattern $index]]
                incr index
            }
            incr step
            lappend expects [list $step [port o_apb_prdata $data_lsb $width] \
                [word $pattern $first $width]]
        }
    }
    return [list $name $step $sets $expects]
}

# STATUS holds context c in bits 2c + 1 to 2c and HIT_HELD in bits 8c + 7 to 8c
foreach {name positions reads} [list \
    ctx_state $context_nets {{0x040 0 0 8}} \
    hits_held [elements hits_held 4] {{0x054 0 0 32}} \
    hit_status [concat [bits hit_open_count] [bits hit_free_entries]] {{0x050 0 0 16}} \
    free_count [bits free_count] {{0x04C 0 0 12}} \
    occupancy [elements occupancy 4] \
        {{0x118 0 0 12} {0x138 0 12 12} {0x158 0 24 12} {0x178 0 36 12}}] {
    lassign [lindex $reads 0] address data_lsb first width
    lappend relations [list $name [list [port o_apb_prdata $data_lsb $width] 1 \
        [concat o_apb_pready $reset $positions] 0] {} [list [reads $name $positions $reads]]]
}

# Close counters
# After a reset, a cause given once, twice or three times must show up in the counter of that
# cause alone. The counts stay below four, so the two low data bits tell them apart, and with
# PWRITE low no write can clear a counter. The event nets are cut so that the units behind
# them cannot hold them low.
set close_nets [concat [bits ev_close] [bits ev_close_cause] [bits ev_hit_close] \
    [bits ev_hit_close_cause]]
# Hit code 4 has no counter, so the hit side uses 5 (TIMEOUT) for its third count. Codes 1, 2
# and 5 still tell every pair of swapped bits apart.
set events {1 2 2 4 4 4}
set hit_events {1 2 2 5 5 5}
# CNT_CLOSE_MARKER, _TIMEOUT and _STANDING, CNT_HIT_CLOSE_FLUSH, _STANDING and _TIMEOUT
set counters {{0x21C 1} {0x220 2} {0x228 3} {0x254 1} {0x258 2} {0x264 3}}
set steps [expr {8 + 2 * [llength $counters]}]
set sets {}
set expects {}
for {set step 1} {$step <= $steps} {incr step} {
    set cause 0
    set hit_cause 0
    if {$step >= 2 && $step < 2 + [llength $events]} {
        set cause [lindex $events [expr {$step - 2}]]
        set hit_cause [lindex $hit_events [expr {$step - 2}]]
    }
    lappend sets [list $step $reset [expr {$step > 1}]] [list $step i_apb_pwrite 0] \
        [list $step [concat [bits ev_close] [bits ev_hit_close]] [expr {$cause ? 3 : 0}]] \
        [list $step [bits ev_close_cause] $cause] [list $step [bits ev_hit_close_cause] $hit_cause]
    set read [expr {($step - 8) / 2}]
    set count 0
    if {$step >= 8 && $step % 2 == 0 && $read < [llength $counters]} {
        lassign [lindex $counters $read] address count
        lappend sets [list $step {i_apb_psel i_apb_penable} 3] \
            [list $step [port i_apb_paddr 0 12] $address]
    } else {
        lappend sets [list $step {i_apb_psel i_apb_penable} 0]
    }
    if {$step >= 8 && $step < $steps} {
        lappend expects [list [expr {$step + 1}] [port o_apb_prdata 0 2] $count]
    }
}
lappend relations [list close_counters \
    [list [port o_apb_prdata 0 2] 2 [concat $reset $close_nets] 0] $close_nets \
    [list [list close_cause $steps $sets $expects]]]

# Hit store reads
# After a reset a hand-over lets the drain walk, and each record read leaves on the hit packet
# port two cycles later. The contexts are cut and held active, so that no record is dropped.
set record [bits hit_rd_data]
set packet [concat [port o_hitpkt_tdata 0 128] [port o_hitpkt_tuser 0 42]]
set patterns [pattern_count [llength $record]]
set steps [expr {$patterns + 5}]
set sets {}
set expects {}
for {set step 1} {$step <= $steps} {incr step} {
    lappend sets [list $step $reset [expr {$step > 1}]] [list $step i_hitpkt_tready 1] \
        [list $step $context_nets 0x55]
    if {$step >= 3 && $step <= $patterns + 3} {
        lappend sets [list $step [bits hit_rd_valid] 1]
    }
    set pattern [expr {$step - 4}]
    if {$pattern >= 0 && $pattern < $patterns} {
        set value [word $pattern 0 [llength $record]]
        lappend sets [list $step $record $value]
        lappend expects [list [expr {$step + 2}] $packet $value]
    }
}
set groups [list $packet 3 [bits hit_rd_valid] 1 \
    [concat $record $context_nets $reset i_hitpkt_tready] 0]
lappend relations [list hit_store $groups $context_nets \
    [list [list hit_rd_data $steps $sets $expects]]]

# Drain entries
# From any state, a record read in one cycle frees its entry in the next, and the count drops
# by one. Only the true bit order turns every power of two into the count below it. The
# netlist keeps hit_hand_valid for this, so that we can rule out a hand-over in that cycle.
set entries [bits hit_drain_entries]
set checks {}
for {set bit 0} {$bit < [llength $entries]} {incr bit} {
    set count [expr {1 << $bit}]
    lappend checks [list drain_entries_$count 3 [list [list 1 $reset 1] \
        [list 1 [bits hit_rd_valid] 1] [list 2 $reset 1] {2 hit_hand_valid 0} \
        [list 2 $entries $count]] [list [list 3 $entries [expr {$count - 1}]]]]
}
set groups [list $entries 2 [concat [bits hit_rd_valid] hit_hand_valid] 0]
lappend relations [list drain_entries $groups {} $checks]

# Ray input
# After a reset, a ray taken in one cycle and allocated in the next reaches the key generator
# inputs in the cycle after. The reset is needed because the netlist keeps the source arbiter
# state one-hot, and from an unknown state two sources could push at once. The slot comes from
# the free list and is left to the key generator relation.
proc float_nan {value} {
    return [expr {(($value >> 23) & 0xFF) == 0xFF && ($value & 0x7FFFFF) != 0}]
}

# Binary16 to single, exactly
proc half_single {half} {
    set sign [expr {$half >> 15}]
    set exponent [expr {($half >> 10) & 0x1F}]
    set mantissa [expr {$half & 0x3FF}]
    if {$exponent == 31} {
        return [expr {($sign << 31) | (0xFF << 23) | ($mantissa << 13)}]
    }
    if {$exponent == 0} {
        if {$mantissa == 0} {
            return [expr {$sign << 31}]
        }
        set exponent 1
        while {($mantissa & 0x400) == 0} {
            set mantissa [expr {$mantissa << 1}]
            incr exponent -1
        }
        set mantissa [expr {$mantissa & 0x3FF}]
    }
    return [expr {($sign << 31) | (($exponent + 112) << 23) | ($mantissa << 13)}]
}

# Observed nets, least significant first in kg_in_t order: origin z, y, x, direction z, y, x,
# NaN, context, cause and marker. The FP16 wrapper takes the floats in binary16 from the ingest
# output stage, the register that the widening into kg_in_data reads, and the other fields from
# kg_in_data. Lanes there are 16 nets wide.
if {$payload_fp16} {
    set lane_width 16
    set lane_nets {}
    foreach lane {2 1 0 5 4 3} {
        lappend lane_nets {*}[bits "kg_in_half\[$lane\]"]
    }
    set fields [bits kg_in_fields]
    set observed [concat $lane_nets [lrange $fields 0 0] [lrange $fields 12 16]]
    set probe kg_in_half
    # The key generator relation sets the float nets by name, since the wrapper reads none
    set kg_in [concat [port kg_in_data 0 192] $fields]
} else {
    set lane_width 32
    set kg_in [bits kg_in_data]
    set lane_nets [lrange $kg_in 0 191]
    set observed [concat [lrange $kg_in 0 192] [lrange $kg_in 204 208]]
    set probe kg_in_data
}
set context_lsb [expr {6 * $lane_width + 1}]

# Rays are {lanes context}, lanes 0 to 5 in the form that the wrapper reads. The FP16 build
# rounds every float at the input, so we offer binary16 values, widened, which come back
# unchanged except that a signalling NaN gets its quiet bit.
set rays {}
for {set pattern 0} {$pattern < [pattern_count [expr {$context_lsb + 1}]]} {incr pattern} {
    set lanes {}
    for {set lane 0} {$lane < 6} {incr lane} {
        lappend lanes [word $pattern [expr {$lane_width * $lane}] $lane_width]
    }
    lappend rays [list $lanes [word $pattern [expr {6 * $lane_width}] 2]]
}

set patterns [llength $rays]
set first 3
set steps [expr {$first + $patterns + 1}]
set sets {}
set expects {}
for {set step 1} {$step <= $steps} {incr step} {
    lappend sets [list $step $reset [expr {$step > 1}]] [list $step $context_nets 0x55]
    if {$step > $first} {
        lappend sets [list $step [bits ev_ray_in] [expr {$step <= $first + $patterns}]]
    }
    set pattern [expr {$step - $first}]
    if {$pattern < 0 || $pattern >= $patterns} {
        lappend sets [list $step i_ray_tvalid 0]
        continue
    }
    # Origin and direction in lanes 0 to 5, context in TUSER bits 17 and 16
    lassign [lindex $rays $pattern] lanes context
    set nan 0
    set data 0
    set kept {}
    for {set lane 0} {$lane < 6} {incr lane} {
        set value [lindex $lanes $lane]
        set single [expr {$payload_fp16 ? [half_single $value] : $value}]
        set data [expr {$data | ($single << (32 * $lane))}]
        if {[float_nan $single]} {
            set nan 1
            if {$payload_fp16} {
                set value [expr {$value | 0x200}]
            }
        }
        lappend kept $value
    }
    lappend sets [list $step {i_ray_tvalid o_ray_tready} 3] \
        [list $step [port i_ray_tdata 0 256] $data] \
        [list $step [port i_ray_tuser 0 26] [expr {$context << 16}]]
    set value $nan
    foreach lane {3 4 5 0 1 2} {
        set value [expr {($value << $lane_width) | [lindex $kept $lane]}]
    }
    lappend expects [list [expr {$step + 2}] $observed [expr {$value | ($context << $context_lsb)}]]
}
separated $probe [concat $lane_nets [lrange $observed $context_lsb [expr {$context_lsb + 1}]]] \
    $expects
lappend relations [list ray_input [list $observed 2 o_ray_tready 1 \
    [concat [bits ev_ray_in] $reset $context_nets] 0] $context_nets \
    [list [list $probe $steps $sets $expects]]]

# Key generator
# After a reset every context has exponent 0, base 0 and the origin key, so an origin of whole
# numbers below 1024 gives those numbers as cells. The Morton code takes x, y and z from the
# top of each bit triple. The other fields pass through, and the octant is the signs of
# direction x, y and z. A ray leaves the five stages five cycles after it enters.
proc float_whole {number} {
    if {$number == 0} {
        return 0
    }
    set exponent 0
    while {(1 << ($exponent + 1)) <= $number} {
        incr exponent
    }
    return [expr {((127 + $exponent) << 23) | (($number - (1 << $exponent)) << (23 - $exponent))}]
}

set kg_out [bits kg_out_data]
# Positions: cause 0 to 1, context 2 to 3, slot 4 to 14, octant 15 to 17, Morton 18 to 47
set patterns [pattern_count 48]
set steps [expr {$patterns + 6}]
set sets {}
set expects {}
for {set step 1} {$step <= $steps} {incr step} {
    lappend sets [list $step $reset [expr {$step > 1}]] [list $step [bits kg_out_ready] 1] \
        [list $step {i_apb_psel i_apb_penable} 0]
    set pattern [expr {$step - 2}]
    if {$pattern < 0 || $pattern >= $patterns} {
        lappend sets [list $step [bits kg_in_valid] 0]
        continue
    }
    set cause [word $pattern 0 2]
    set context [word $pattern 2 2]
    set slot [word $pattern 4 11]
    set octant [word $pattern 15 3]
    set morton [word $pattern 18 30]
    # kg_in_t: marker, cause, context, slot, NaN, direction x, y, z, origin x, y, z
    set value [expr {($cause << 206) | ($context << 204) | ($slot << 193)}]
    for {set axis 0} {$axis < 3} {incr axis} {
        set cell 0
        for {set bit 0} {$bit < 10} {incr bit} {
            set cell [expr {$cell | ((($morton >> (3 * $bit + 2 - $axis)) & 1) << $bit)}]
        }
        set sign [expr {($octant >> (2 - $axis)) & 1}]
        set value [expr {$value | ((($sign << 31) | 0x3F800000) << (160 - 32 * $axis)) | \
            ([float_whole $cell] << (64 - 32 * $axis))}]
    }
    lappend sets [list $step [bits kg_in_valid] 1] [list $step $kg_in $value]
    # kg_out_t: marker, cause, context, NaN, key context, octant and Morton, slot
    lappend expects [list [expr {$step + 5}] $kg_out [expr {($cause << 49) | ($context << 47) | \
        ($context << 44) | ($octant << 41) | ($morton << 11) | $slot}]]
}
set kg_nets [concat $kg_in [bits kg_in_valid] [bits kg_out_ready]]
lappend relations [list key_generator [list $kg_out 6 [concat $kg_nets $reset] 0] $kg_nets \
    [list [list kg_out_data $steps $sets $expects]]]

# Dispatch slots
# From any state, an element that dispatch takes leaves its slot on the free port six cycles
# after it was offered. A ready in the next cycle shows that it was taken, so we offer one
# more element after the last. Every element ends its batch, with context, octant and Morton
# code 0.
proc slots {name valid ready data other} {
    global reset
    set patterns [pattern_count 11]
    set steps [expr {$patterns + 6}]
    set sets {}
    set expects {}
    for {set step 1} {$step <= $steps} {incr step} {
        lappend sets [list $step $reset 1] [list $step [bits $other] 0]
        if {$step <= $patterns + 2} {
            lappend sets [list $step [bits $ready] 1]
        }
        set pattern [expr {$step - 1}]
        if {$pattern > $patterns} {
            lappend sets [list $step [bits $valid] 0]
            continue
        }
        set value [expr {$pattern < $patterns ? [word $pattern 0 11] : 0}]
        # Batch-last is bit 46 of a sorted element
        lappend sets [list $step [bits $valid] 1] [list $step [bits $data] \
            [expr {$data eq "sorted_data" ? (1 << 46) | $value : $value}]]
        if {$pattern < $patterns} {
            lappend expects [list [expr {$step + 6}] [bits free_slot] $value]
        }
    }
    return [list $name $steps $sets $expects]
}

set stream_nets [concat [bits sorted_valid] [bits sorted_data] [bits byp_valid] [bits byp_data]]
lappend relations [list dispatch_slots [list [bits free_slot] 6 \
    [concat [bits sorted_ready] [bits byp_ready]] 1 [concat $stream_nets $reset] 0] \
    $stream_nets [list [slots sorted_slot sorted_valid sorted_ready sorted_data byp_valid] \
    [slots bypass_slot byp_valid byp_ready byp_data sorted_valid]]]

# Dispatch packets
# After a reset, an element comes out on the packet port seven cycles after it was offered,
# with its octant in the TUSER flags (bits 25 to 23). Only its own context is active when it
# enters, so the packet shows up only if dispatch reads that context from the element. Sorted
# and bypass elements go in separate runs, because dispatch may pause between the two.
proc packets {name valid data other} {
    global context_nets reset
    set patterns [pattern_count 5]
    set steps [expr {$patterns + 8}]
    set observed [concat [port o_pkt_tuser 23 3] o_pkt_tvalid]
    set sets {}
    set expects {}
    for {set step 1} {$step <= $steps} {incr step} {
        set pattern [expr {$step - 2}]
        set offered [expr {$pattern >= 0 && $pattern < $patterns}]
        lappend sets [list $step $reset [expr {$step > 1}]] [list $step i_pkt_tready 1] \
            [list $step [bits $other] 0] [list $step [bits $valid] $offered]
        if {!$offered} {
            continue
        }
        set context [word $pattern 0 2]
        set octant [word $pattern 2 3]
        # Sorted: batch-last in bit 46, key from bit 11. Bypass: context and octant from bit 11.
        if {$data eq "sorted_data"} {
            set value [expr {(1 << 46) | ($context << 44) | ($octant << 41)}]
        } else {
            set value [expr {($context << 14) | ($octant << 11)}]
        }
        lappend sets [list $step [bits $data] $value] \
            [list $step $context_nets [expr {1 << (2 * $context)}]]
        lappend expects [list [expr {$step + 7}] $observed [expr {$octant | 8}]]
    }
    return [list $name $steps $sets $expects]
}

# The netlist keeps the save ready and the prefix length so that we can cut them. They do not
# matter to elements that end their batch and go out, and the cut keeps the save engine and
# the register file out of the cone.
set side_nets [concat save_ready [port cfg_prefix_len 0 5]]
lappend relations [list dispatch_packets [list [concat [port o_pkt_tuser 23 3] o_pkt_tvalid] 9 \
    [concat $stream_nets $context_nets $reset i_pkt_tready] 0] \
    [concat $stream_nets $context_nets $side_nets] \
    [list [packets sorted_packets sorted_valid sorted_data byp_valid] \
    [packets bypass_packets byp_valid byp_data sorted_valid]]]

# Netlist
yosys read_verilog $::env(GATE_NETLIST)
yosys hierarchy -top ath_rsu
yosys proc
# Macro outputs take any value
yosys delete t:fakeram* t:fakeregfile*
yosys add -input order_expect 256
yosys splitnets -ports

# Named nets
# Every net that a relation names must be in the netlist. They are kept, and the other
# aliases go.
set named {}
foreach relation $relations {
    lassign $relation name groups cuts checks
    foreach {nets depth} $groups {
        lappend named {*}$nets
    }
    foreach check $checks {
        foreach item [concat [lindex $check 2] [lindex $check 3]] {
            lappend named {*}[lindex $item 1]
        }
    }
}
set wanted {}
foreach net [lsort -unique $named] {
    lappend wanted "ath_rsu/[string trimleft $net \\]"
}
set handle [file tempfile path order_named.txt]
puts $handle [join $wanted \n]
close $handle
yosys select -read $path
yosys tee -q -o $path select -list %
set found [dict create]
set handle [open $path]
foreach net [split [string trim [read $handle]] \n] {
    dict set found $net 1
}
close $handle
file delete $path
foreach net $wanted {
    if {![dict exists $found $net]} {
        error "gate-order: $net is not in the netlist"
    }
}
yosys setattr -set keep 1
yosys select -clear
yosys opt_clean -purge
load_graph

# Relations in order, since a cut stays for the rest of the run
foreach relation $relations {
    lassign $relation name groups cuts checks
    if {[llength $cuts] > 0} {
        cut $cuts
    }
    cone $groups
    foreach check $checks {
        check {*}$check
    }
}
puts "gate-order: every relation holds"
