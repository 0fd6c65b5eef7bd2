# Every control-transfer form of RV64GC, with 32-bit instructions placed across
# chunk and line boundaries.
	.option	rvc
	.text
	.globl	_start
_start:
	c.j	forms
	c.nop

# JALR LINK FORMS
# rd and rs1 cover the pairs of the return-address hint table.
forms:
	.option	norvc
	jalr	x0, 0(x10)
	jalr	x0, 0(x1)
	jalr	x0, 0(x5)
	jalr	x10, 0(x1)
	jalr	x10, 0(x5)
	jalr	x10, 0(x11)
	jalr	x1, 0(x10)
	jalr	x5, 0(x10)
	jalr	x1, 0(x1)
	jalr	x5, 0(x5)
	jalr	x1, 0(x5)
	jalr	x5, 0(x1)
	jalr	x1, 16(x5)
	jalr	x5, -32(x1)
	.option	rvc
	c.jr	x1
	c.jr	x5
	c.jr	x10
	c.jalr	x1
	c.jalr	x5
	c.jalr	x10
	c.ebreak

# JAL FORMS
	.option	norvc
	jal	x0, forms
	jal	x1, forms
	jal	x5, forms
	jal	x10, far_forward
	jal	x1, far_forward
	.option	rvc
	c.j	forms
	c.j	_start

# CONDITIONAL BRANCHES
	.option	norvc
	beq	x10, x11, forms
	bne	x10, x11, forms
	blt	x10, x11, forms
	bge	x10, x11, far_forward
	bltu	x10, x11, far_forward
	bgeu	x10, x11, _start
	.option	rvc
	c.beqz	x8, forms
	c.bnez	x9, conditional_back
conditional_back:
	c.beqz	x15, conditional_back
	c.bnez	x15, conditional_back

# STRADDLING 32-BIT BRANCHES
# An odd count of compressed instructions before each 32-bit branch moves it across
# the next 32-byte or 64-byte boundary.
	.balign	64
	.rept	15
	c.nop
	.endr
	.option	norvc
	jal	x1, forms
	.option	rvc
	.rept	13
	c.nop
	.endr
	.option	norvc
	beq	x12, x13, forms
	.option	rvc
	.rept	15
	c.addi	x10, 1
	.endr
	.option	norvc
	jalr	x1, 8(x5)
	jalr	x0, 0(x1)
	.option	rvc
	c.nop
	.option	norvc
	jal	x0, far_forward
	.option	rvc
	.rept	14
	c.nop
	.endr
	.option	norvc
	bne	x14, x15, far_forward
	.option	rvc

# BRANCHES ACROSS A LINE END
# Each 32-bit transfer starts in parcel 31 and ends in the next line.
	.irp	form, 0, 1, 2, 3, 4, 5
	.balign	64
	.option	rvc
	.rept	31
	c.nop
	.endr
	.option	norvc
	.if	\form == 0
	jal	x0, forms
	.elseif	\form == 1
	jalr	x0, 0(x1)
	.elseif	\form == 2
	jalr	x1, 0(x10)
	.elseif	\form == 3
	jalr	x5, 0(x1)
	.elseif	\form == 4
	jalr	x10, 0(x11)
	.else
	bgeu	x10, x11, forms
	.endif
	.option	rvc
	.endr

# NOT BRANCHES
# Compressed forms that share bits with branches: c.jal does not exist on RV64 and
# its encoding is c.addiw, c.mv has rs2 non-zero, c.add likewise.
	c.addiw	x10, 5
	c.mv	x1, x5
	c.add	x1, x5
	c.li	x1, 1
	.option	norvc
	auipc	x1, 0
	lui	x5, 0x12345
	addi	x0, x0, 0
	.option	rvc

# FAR TARGETS
	.balign	64
	.option	norvc
	.rept	20
	nop
	.endr
	.option	rvc
	.rept	2000
	c.nop
	.endr
far_forward:
	c.j	_start
	.option	norvc
	jal	x1, _start
	beq	x1, x5, far_forward
	.option	rvc
	c.bnez	x10, far_forward
	.rept	40
	c.nop
	.endr
	.option	norvc
	jal	x1, forms
	.option	rvc
	c.jr	x1
