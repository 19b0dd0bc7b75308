# ============================================================================
# macro_place.tcl : turn RAM macro pins to the core and onto tracks
# ============================================================================
# Runs after macro placement. The register-file macros have their signal pins
# on M4 along one long edge, one pin every third M4 track, and M4 power rails
# 0.096 um wide that end 0.024 um behind the pin column. About a quarter of the
# pins lie in line with a rail, so any wire or via of the router that reaches
# past such a pin's inner edge breaks the 0.072 um spacing of wide M4 (and the
# 0.04 um end-to-end spacing). The router takes a pin at an M5 track that
# crosses it, and the M4 enclosure of its via reaches 0.023 um to each side.
# Each macro is therefore moved so that its pins lie on M4 tracks with an M5
# track on the pin's outer edge, which keeps every wire and via of the access
# inside the pin on the rail side, and mirrored so that its pin edge faces the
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
set half_pin [expr {round(0.012 * $dbu)}]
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
    # An M5 track on the pin's outer edge, away from the macro
    set box [$inst getBBox]
    if {$pin_x < ([$box xMin] + [$box xMax]) / 2} {
        set track_x [expr {$pin_x - $half_pin}]
    } else {
        set track_x [expr {$pin_x + $half_pin}]
    }
    set dx [expr {(($offset - $track_x) % $pitch + $pitch) % $pitch}]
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
puts "macro_place: $moved macros turned to the core, pins on M4 tracks with an M5 track on the outer edge"
