; wait in tight mode after a vector load and after vector compute

    movi r1, 0x100 || movi r2, 5
    vld.w v1, [va0+0]
    wait
    vred.add r3, v1
    wait
    add r4, r3, r2
    vadd.w v2, v1, r2
    nop
    wait || movi r5, 7
    stw r4, [r1+0]
    stw r5, [r1+4]
    halt

.check 0x10100 8

.data 0x40000
    .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
