# Entry for the C programs: stack, call main, spin.
	.text
	.globl	_start
_start:
	la	sp, stack_top
	call	main
	mv	t0, a0
	jalr	x5, 0(t0)
spin:
	j	spin

	.bss
	.balign	16
	.skip	4096
stack_top:
