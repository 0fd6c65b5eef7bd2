# Direct branches across page ends, and jal at both ends of its reach. The program is
# linked 64 bytes below a page end, and .top 1 MiB above it.
	.option	rvc
	.option	norelax
	.text
	.globl	_start
_start:
	.rept	31
	c.nop
	.endr

# The jal in the last parcel of the page is carried into the next line, so its page
# delta counts from the page before that line.
bottom_far:
	.option	norvc
	jal	x0, top_far
	jal	x1, _start
	beq	x10, x11, _start
	.option	rvc
	c.beqz	x8, _start
	c.j	bottom_far
	c.jr	x1

	.section	.top, "ax"
top:
	.rept	30
	c.nop
	.endr
top_far:
	c.nop
	.option	norvc
	jal	x0, bottom_far
	bne	x1, x5, top
	.option	rvc
	c.bnez	x9, top_far
	c.jr	x1
