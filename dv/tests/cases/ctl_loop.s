; -----------------------------------------------------------------------------
; ctl_loop.s : zero-overhead loops, nesting, shared ends and counts
; -----------------------------------------------------------------------------

    movi r1, 0 || movi r2, 0
    movi r3, 0 || movi r4, 0
    movi r5, 3 || movi r6, 0
    movi r7, 0 || movi r8, 0

; three-packet body, immediate count
    loop lp0, 4, body_a, end_a
body_a:
    addi r1, r1, 1
    nop
end_a:
    addi r2, r2, 2

; one-packet body with START equal to END
    loop lp1, 5, body_b, body_b
    nop
    nop
body_b:
    addi r3, r3, 1

; nested loops sharing one END
    loop lp0, 3, outer_c, end_c
outer_c:
    addi r4, r4, 1
    loop lp1, r5, inner_c, end_c
inner_c:
    addi r6, r6, 1
    nop
end_c:
    addi r7, r7, 1

; nested loops with different ENDs
    loop lp0, 2, outer_d, end_d
outer_d:
    loop lp1, 2, inner_d, inner_end_d
inner_d:
    addi r8, r8, 1
    nop
inner_end_d:
    addi r8, r8, 16
end_d:
    addi r8, r8, 256

; counts of 0 and 1 both run the body once
    movi r9, 0 || movi r10, 0
    loop lp0, 0, body_e, end_e
body_e:
    nop
    nop
end_e:
    addi r9, r9, 1
    loop lp1, r0, body_f, end_f
body_f:
    nop
    nop
end_f:
    addi r10, r10, 1
    loop lp1, 1, body_g, end_g
body_g:
    nop
    nop
end_g:
    addi r10, r10, 1

; a taken branch in the END packet leaves the loop
    movi r11, 0
    loop lp0, 5, body_h, end_h
body_h:
    addi r11, r11, 1
    cmpi.eq p1, r11, 2
end_h:
    (p1) br out_h
out_h:
    addi r12, r11, 0
    halt
