"""Transaction-level reference model of Ithaca-HSIC."""
