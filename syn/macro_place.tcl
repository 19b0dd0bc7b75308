# ============================================================================
# macro_place.tcl : turn RAM macro pins to the core and onto tracks
# ============================================================================
# Runs after macro placement. The register-file macros have their signal pins
# on M4 along one long edge, one pin every third M4 track, with M4 power rails
# of the macro ending 0.024 um behind the pin column. Where the pin column lies
# under an M5 track, the router drops the pins of many nets from that one
# track, which shorts them, and the M4 enclosure of those vias comes too near
# the rail ends. Each macro is therefore moved so that its pins lie on M4
# tracks and halfway between two M5 tracks, which leaves only planar access on
# M4 from outside the macro, and mirrored so that its pin edge faces the
# middle of the core. A soft placement blockage in front of the pin edge
# leaves the access wires room (soft, because the row end cells next to the
# macro lie in it).

set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set core_mid [expr {([$core xMin] + [$core xMax]) / 2}]

# M4 runs horizontally and M5 vertically, both on a 0.048 um pitch with a
# 0.012 um offset (the platform's track file).
set pitch [expr {round(0.048 * $dbu)}]
set offset [expr {round(0.012 * $dbu)}]
set between [expr {$offset + $pitch / 2}]
set pin_room [expr {round(3.0 * $dbu)}]

proc pin_edge_x {inst} {
    # x of the pin column's centre, from the first signal pin of the macro
    foreach iterm [$inst getITerms] {
        if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
            continue
        }
        set box [$iterm getBBox]
        return [expr {([$box xMin] + [$box xMax]) / 2}]
    }
    return ""
}

set moved 0
foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    set box [$inst getBBox]
    set x0 [$box xMin]
    set y0 [$box yMin]
    set mid [expr {($x0 + [$box xMax]) / 2}]

    # Pins toward the middle of the core
    set pin_x [pin_edge_x $inst]
    set pins_left [expr {$pin_x < $mid}]
    set want_left [expr {$mid >= $core_mid}]
    if {$pins_left != $want_left} {
        set orient [$inst getOrient]
        set flipped [dict get {R0 MY MY R0 MX R180 R180 MX} $orient]
        $inst setOrient $flipped
    }

    # Lower-left corner back in place, then onto the track grid
    set box [$inst getBBox]
    lassign [$inst getLocation] lx ly
    set lx [expr {$lx + $x0 - [$box xMin]}]
    set ly [expr {$ly + $y0 - [$box yMin]}]
    $inst setLocation $lx $ly
    set pin_x [pin_edge_x $inst]
    set iterm_y ""
    foreach iterm [$inst getITerms] {
        if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
            set pbox [$iterm getBBox]
            set iterm_y [expr {([$pbox yMin] + [$pbox yMax]) / 2}]
            break
        }
    }
    set dx [expr {(($between - $pin_x) % $pitch + $pitch) % $pitch}]
    set dy [expr {(($offset - $iterm_y) % $pitch + $pitch) % $pitch}]
    set box [$inst getBBox]
    if {[$box xMax] + $dx > [$core xMax]} {
        set dx [expr {$dx - $pitch}]
    }
    if {[$box yMax] + $dy > [$core yMax]} {
        set dy [expr {$dy - $pitch}]
    }
    $inst setLocation [expr {$lx + $dx}] [expr {$ly + $dy}]
    $inst setPlacementStatus $status

    # No cells in front of the pins
    set box [$inst getBBox]
    set pin_x [pin_edge_x $inst]
    if {$pin_x < ([$box xMin] + [$box xMax]) / 2} {
        set bx0 [expr {[$box xMin] - $pin_room}]
        set bx1 [$box xMin]
    } else {
        set bx0 [$box xMax]
        set bx1 [expr {[$box xMax] + $pin_room}]
    }
    [odb::dbBlockage_create $block $bx0 [$box yMin] $bx1 [$box yMax]] setSoft
    incr moved
}
puts "macro_place: $moved macros turned to the core, pins on M4 tracks between M5 tracks"
